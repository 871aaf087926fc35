// Receive front unit test

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

#include "../../model/jbf_afe_model.h"
#include "../common/unit_bench.h"
#include "verilated.h"

using namespace afe;

namespace {

// Core clock at 600 MHz, rounded to whole picoseconds. The frame clocks run
// at one frame per slot (clk/16 in the full build).
constexpr int64_t kCorePs = 1666;
constexpr int64_t kFramePs = kSlotCycles * kCorePs;
constexpr int kMaxMismatches = 10;
// Largest skew between front ends
constexpr int kMaxSkew = 2;

// Field access on ports of any width
template <typename T>
void put(T &port, int lsb, int width, uint32_t value) {
  uint64_t mask = ((uint64_t(1) << width) - 1) << lsb;
  port = T((uint64_t(port) & ~mask) | ((uint64_t(value) << lsb) & mask));
}

template <std::size_t N>
void put(VlWide<N> &port, int lsb, int width, uint32_t value) {
  unit_bench::put_bits(port.data(), lsb, width, value);
}

template <typename T>
uint32_t get(const T &port, int lsb, int width) {
  return uint32_t((uint64_t(port) >> lsb) & ((uint64_t(1) << width) - 1));
}

template <std::size_t N>
uint32_t get(const VlWide<N> &port, int lsb, int width) {
  return uint32_t(unit_bench::get_bits(port.data(), lsb, width));
}

// The value of a port of any width as 32-bit words, to compare it at two instants
template <typename T>
void append_words(std::vector<uint32_t> &words, const T &port) {
  uint64_t value = uint64_t(port);
  words.push_back(uint32_t(value));
  words.push_back(uint32_t(value >> 32));
}

template <std::size_t N>
void append_words(std::vector<uint32_t> &words, const VlWide<N> &port) {
  for (std::size_t k = 0; k < N; k++) words.push_back(port.data()[k]);
}

// The core side of one lane's FIFO, from the tb_fifo_* outputs of tb_afe. A top that
// wraps tb_afe without them (the two-lane build) has no tap.
template <typename T, typename = void>
struct HasFifoTap : std::false_type {};

template <typename T>
struct HasFifoTap<T, std::void_t<decltype(std::declval<T &>().tb_fifo_up)>> : std::true_type {};

struct FifoTap {
  bool available = false;
  bool up = false, valid = false, overflow = false;
  uint32_t count = 0;
  std::array<uint32_t, 8> head{};
};

template <typename Top>
FifoTap read_fifo_tap(Top &dut, int lane) {
  FifoTap tap;
  if constexpr (HasFifoTap<Top>::value) {
    tap.available = true;
    tap.up = get(dut.tb_fifo_up, lane, 1);
    tap.valid = get(dut.tb_fifo_valid, lane, 1);
    tap.overflow = get(dut.tb_fifo_overflow_q, lane, 1);
    tap.count = get(dut.tb_fifo_count, 8 * lane, 8);
    for (int w = 0; w < 8; w++) tap.head[w] = get(dut.tb_fifo_head, 256 * lane + 32 * w, 32);
  }
  return tap;
}

// One named piece of core-domain state, as words
struct Probe {
  std::string name;
  std::vector<uint32_t> words;
};

// A front-end reset that fell between two core edges, followed over the next ones
struct HoldWatch {
  int lane;
  int64_t fall_cycle;  // core edges before the fall
  bool done = false;
};

// A front-end reset to place, once the release cadence is known, in the cycle that lies a given
// number of cycles before a release decision, at a fraction of the core period
struct PlannedHold {
  int64_t plan_cycle;
  int lane;
  double fraction;
  int64_t jitter_ps;
  int before_decision;
};

// A front-end reset pulse of an up lane, short enough to lie between two core edges or to
// straddle one, followed until the lane rejoins
struct ResetPulse {
  int64_t plan_cycle;
  int lane;
  int64_t width_ps;
  int edges_low;  // core edges that must see the pin low
  double fraction;
  int before_decision;
  int64_t fall_time = -1, rise_time = -1;
  int64_t fall_frame = -1;  // last frame number driven before the fall
  int64_t lost_cycle = -1, rejoin_cycle = -1;
  int64_t first_frame = -1;  // first frame delivered after the rejoin
};

// A reset pin change as applied, with the core edges and the lane's frames before it
struct ResetRecord {
  int64_t time;
  int lane;
  bool value;
  int64_t cycle;
  int64_t frame;
};

// What one lane presents on one frame clock edge
struct FrameStim {
  bool valid = true;
  uint8_t index = 0;
};

class Tb;

struct Scenario {
  std::string name;
  int64_t cycles = 8000;
  int64_t watchdog = 4000;
  // Core clock held low from and up to these times (ps)
  int64_t clock_stop_from = -1;
  int64_t clock_stop_to = -1;
  std::function<void(Tb &)> setup;
  std::function<void(Tb &, int64_t)> on_cycle;
  std::function<void(Tb &, int, int64_t, FrameStim &)> on_frame;
  std::function<std::string(Tb &)> check;
};

// A reset pin change at any time; lane -1 is the core reset. With hold_check, a front-end
// reset that falls must change no core-domain state before the next core edge.
struct AsyncReset {
  int64_t time;
  int lane;
  bool value;
  bool hold_check = false;
};

class Tb {
 public:
  Tb(VerilatedContext *context, const Scenario &scenario, uint32_t seed)
      : dut(new TbTop{context}), model(in), rng(seed), scenario_(scenario) {
    for (int i = 0; i < kLanes; i++) {
      phase[i] = pick_phase();
      skew[i] = 0;
    }
    base = uint8_t(rng());
    for (int e = 0; e < kElements; e++) {
      in.channel_map[e] = uint8_t(e);
    }
  }

  // A frame clock phase that never coincides with a core clock edge
  int64_t pick_phase() {
    int64_t offset;
    do {
      offset = int64_t(rng() % kFramePs);
    } while (offset % (kCorePs / 2) < 20 || offset % (kCorePs / 2) > kCorePs / 2 - 20);
    return offset;
  }

  uint8_t normal_index(int lane, int64_t n) const { return uint8_t(base + n - skew[lane]); }

  // Move a reset change off every clock edge
  int64_t off_edges(int64_t time) const {
    for (;;) {
      bool clash = time % (kCorePs / 2) == 0;
      for (int i = 0; i < kLanes; i++) {
        clash = clash || (time >= phase[i] && (time - phase[i]) % (kFramePs / 2) == 0);
      }
      if (!clash) return time;
      time += 3;
    }
  }

  bool run();

  std::unique_ptr<TbTop> dut;
  Inputs in;
  Model model;
  std::array<int64_t, kLanes> phase{};
  std::array<int, kLanes> skew{};
  uint8_t base = 0;
  std::vector<AsyncReset> async_resets;
  std::vector<ResetRecord> reset_log;
  std::array<int64_t, kLanes> frame_number{};
  int64_t cycle = 0;
  std::mt19937 rng;

  // Observations from the design
  std::array<int, kLanes> seen_slip{}, seen_missing{}, seen_lost{}, seen_overflow{}, seen_silent{};
  std::array<int, kLanes> seen_mark{};
  int seen_acquired = 0;
  int64_t last_acquired_cycle = -1;
  int64_t zeroed_dead = 0;
  std::array<int64_t, kLanes> lane_up_rise{};
  std::array<int, kLanes> lane_up_rises{};
  uint8_t lane_up = 0;
  int64_t idle_rise_cycle = 0;
  std::array<int64_t, kLanes> overflow_cycle{};
  int overflow_back_to_back = 0;

  // Front-end resets checked between two core edges
  std::vector<PlannedHold> hold_plan;
  int planned_holds = 0;
  int hold_checks = 0;
  std::array<int, kLanes> hold_resets{};
  std::vector<HoldWatch> hold_watches;
  std::vector<std::string> hold_errors;

  // Short front-end reset pulses, and the frames each lane delivered
  std::vector<ResetPulse> pulses;
  std::array<std::array<uint16_t, kChannels>, kLanes> slot_samples{};
  std::array<int, kLanes> slot_real{};
  std::array<int64_t, kLanes> delivered_frame{};
  std::array<int64_t, kLanes> delivered_cycle{};

  void hold_error(const std::string &why);

 private:
  void drive_frame(int lane, int64_t n);
  void drive_dut();
  bool compare();
  std::vector<Probe> core_probes();
  void start_hold(int lane, int64_t time);
  void check_hold(const std::vector<Probe> &before, const std::vector<int> &lanes, int64_t time,
                  bool on_edge);
  void follow_holds();

  const Scenario &scenario_;
  int mismatches_ = 0;
};

void Tb::drive_frame(int lane, int64_t n) {
  FrameStim stim;
  stim.index = normal_index(lane, n);
  if (scenario_.on_frame) {
    scenario_.on_frame(*this, lane, n, stim);
  }
  in.frame_valid[lane] = stim.valid;
  in.frame_index[lane] = stim.index;
  in.frame_seq[lane] = (uint32_t(lane) << 24) | uint32_t(n & 0xFFFFFF);
}

void Tb::drive_dut() {
  dut->rst_n = in.rst_n;
  uint8_t afe_rst = 0, valid = 0;
  for (int i = 0; i < kLanes; i++) {
    afe_rst |= uint8_t(in.afe_rst_n[i] << i);
    valid |= uint8_t(in.frame_valid[i] << i);
    put(dut->afe_frame_index, 8 * i, 8, in.frame_index[i]);
    for (int c = 0; c < kChannels; c++) {
      put(dut->afe_frame_data, (i * kChannels + c) * 14, 14, frame_sample(i, in.frame_seq[i], c));
    }
  }
  dut->afe_rst_n = afe_rst;
  dut->afe_frame_valid = valid;
  for (int e = 0; e < kElements; e++) {
    put(dut->tb_channel_map, e * 7, 7, in.channel_map[e]);
    put(dut->tb_dead_mask, e, 1, in.dead_mask[e]);
  }
  dut->tb_lane_enable = in.lane_enable;
  dut->tb_reacquire_pulse = in.reacquire;
  dut->seq_afe_idle_q = in.idle;
}

bool Tb::compare() {
  std::string diff;
  char buf[256];
  const Sched &sched = model.sched();
  if (dut->tb_sched_run != sched.run || dut->tb_sched_cycle != uint32_t(sched.cycle) ||
      dut->tb_sched_round != uint32_t(sched.round)) {
    snprintf(buf, sizeof buf, " sched run/cycle/round %d/%d/%d expected %d/%d/%d",
             dut->tb_sched_run, dut->tb_sched_cycle, dut->tb_sched_round, sched.run, sched.cycle,
             sched.round);
    diff += buf;
  }
  for (int i = 0; i < kLanes; i++) {
    const Lane &lane = model.lane(i);
    bool valid = (dut->tb_sample_valid >> i) & 1;
    bool zeroed = (dut->tb_sample_zeroed >> i) & 1;
    uint32_t channel = get(dut->tb_sample_channel, 4 * i, 4);
    uint32_t sample = get(dut->tb_sample_value, 14 * i, 14);
    if (valid != lane.out_valid || zeroed != lane.out_zeroed ||
        channel != uint32_t(lane.out_channel) || sample != lane.out_sample) {
      snprintf(buf, sizeof buf,
               " lane %d valid/zeroed/channel/sample %d/%d/%u/0x%04x expected %d/%d/%d/0x%04x", i,
               valid, zeroed, channel, sample, lane.out_valid, lane.out_zeroed, lane.out_channel,
               lane.out_sample);
      diff += buf;
    }
    if (lane.out_dead) {
      zeroed_dead++;
    }
  }
  const Events &ev = model.events();
  Events got;
  got.slip = dut->tb_event_slip;
  got.missing = dut->tb_event_missing;
  got.lost = dut->tb_event_lost;
  got.overflow = dut->tb_event_overflow;
  got.silent = dut->tb_event_silent;
  got.mark = dut->tb_event_mark;
  got.acquired = dut->tb_event_acquired;
  if (!(got == ev)) {
    snprintf(buf, sizeof buf,
             " events slip/missing/lost/overflow/silent/mark/acq %02x/%02x/%02x/%02x/%02x/%02x/%d "
             "expected %02x/%02x/%02x/%02x/%02x/%02x/%d",
             got.slip, got.missing, got.lost, got.overflow, got.silent, got.mark, got.acquired,
             ev.slip, ev.missing, ev.lost, ev.overflow, ev.silent, ev.mark, ev.acquired);
    diff += buf;
  }
  if (dut->tb_lane_up != model.lane_up()) {
    snprintf(buf, sizeof buf, " lane_up %02x expected %02x", dut->tb_lane_up, model.lane_up());
    diff += buf;
  }
  if (!diff.empty()) {
    printf("[afe] cycle %lld mismatch:%s\n", (long long)cycle, diff.c_str());
    return false;
  }

  // Record what happened, for the scenario checks
  for (int i = 0; i < kLanes; i++) {
    seen_slip[i] += (got.slip >> i) & 1;
    seen_missing[i] += (got.missing >> i) & 1;
    seen_lost[i] += (got.lost >> i) & 1;
    seen_overflow[i] += (got.overflow >> i) & 1;
    if ((got.overflow >> i) & 1) {
      if (seen_overflow[i] > 1 && overflow_cycle[i] == cycle - 1) overflow_back_to_back++;
      overflow_cycle[i] = cycle;
    }
    seen_silent[i] += (got.silent >> i) & 1;
    seen_mark[i] += (got.mark >> i) & 1;
    if (((dut->tb_lane_up >> i) & 1) && !((lane_up >> i) & 1)) {
      lane_up_rise[i] = cycle;
      lane_up_rises[i]++;
    }
  }
  if (got.acquired) {
    seen_acquired++;
    last_acquired_cycle = cycle;
    printf("[afe] cycle %lld: acquired, expected index %u, lanes up %02x\n", (long long)cycle,
           model.expected(), dut->tb_lane_up);
  }
  for (int i = 0; i < kLanes; i++) {
    if ((got.slip | got.missing | got.lost | got.overflow | got.silent) >> i & 1) {
      printf("[afe] cycle %lld: lane %d%s%s%s%s%s%s\n", (long long)cycle, i,
             (got.slip >> i & 1) ? " slip" : "", (got.missing >> i & 1) ? " missing" : "",
             (got.lost >> i & 1) ? " lost" : "", (got.overflow >> i & 1) ? " overflow" : "",
             (got.silent >> i & 1) ? " silent" : "", (got.mark >> i & 1) ? " marking" : "");
    }
  }
  lane_up = dut->tb_lane_up;
  return true;
}

// Every core-domain output of the bench, and the core side of every lane's FIFO
std::vector<Probe> Tb::core_probes() {
  std::vector<Probe> probes;
  auto add = [&probes](const std::string &name, const auto &port) {
    Probe probe{name, {}};
    append_words(probe.words, port);
    probes.push_back(probe);
  };
  add("tb_sched_run", dut->tb_sched_run);
  add("tb_sched_cycle", dut->tb_sched_cycle);
  add("tb_sched_round", dut->tb_sched_round);
  add("tb_sample_valid", dut->tb_sample_valid);
  add("tb_sample_zeroed", dut->tb_sample_zeroed);
  add("tb_sample_channel", dut->tb_sample_channel);
  add("tb_sample_value", dut->tb_sample_value);
  add("tb_event_slip", dut->tb_event_slip);
  add("tb_event_missing", dut->tb_event_missing);
  add("tb_event_lost", dut->tb_event_lost);
  add("tb_event_overflow", dut->tb_event_overflow);
  add("tb_event_silent", dut->tb_event_silent);
  add("tb_event_mark", dut->tb_event_mark);
  add("tb_event_acquired", dut->tb_event_acquired);
  add("tb_lane_up", dut->tb_lane_up);
  for (int i = 0; i < kLanes; i++) {
    FifoTap tap = read_fifo_tap(*dut, i);
    if (!tap.available) break;
    std::string lane = "lane " + std::to_string(i) + " ";
    probes.push_back({lane + "fifo_up", {tap.up}});
    probes.push_back({lane + "fifo_valid", {tap.valid}});
    probes.push_back({lane + "fifo_count", {tap.count}});
    probes.push_back({lane + "fifo_head", std::vector<uint32_t>(tap.head.begin(), tap.head.end())});
    probes.push_back({lane + "fifo_overflow_q", {tap.overflow}});
  }
  return probes;
}

void Tb::hold_error(const std::string &why) {
  printf("[afe] cycle %lld: %s\n", (long long)cycle, why.c_str());
  hold_errors.push_back(why);
}

// The lane must be up with frames in its FIFO when its front end goes into reset
void Tb::start_hold(int lane, int64_t time) {
  FifoTap tap = read_fifo_tap(*dut, lane);
  bool up = (dut->tb_lane_up >> lane) & 1;
  bool model_up = (model.lane_up() >> lane) & 1;
  if (!up || !model_up || (tap.available && (!tap.up || tap.count == 0))) {
    char buf[200];
    snprintf(buf, sizeof buf,
             "lane %d not up with frames in its FIFO at its front-end reset at %lld ps "
             "(lane_up %d, model %d, fifo_up %d, fifo_count %u)",
             lane, (long long)time, up, model_up, tap.up, tap.count);
    hold_error(buf);
  }
  hold_watches.push_back({lane, cycle});
  hold_checks++;
}

// Nothing in the core domain changes between the fall of a front-end reset and the next core edge
void Tb::check_hold(const std::vector<Probe> &before, const std::vector<int> &lanes, int64_t time,
                    bool on_edge) {
  char buf[400];
  int64_t into = time % kCorePs;
  if (on_edge) {
    snprintf(buf, sizeof buf, "front-end reset at %lld ps falls on a clock edge", (long long)time);
    hold_error(buf);
    return;
  }
  std::vector<Probe> after = core_probes();
  bool held = true;
  for (size_t k = 0; k < before.size() && k < after.size(); k++) {
    if (before[k].words == after[k].words) continue;
    held = false;
    std::string values;
    if (before[k].words.size() <= 2) {
      auto value = [](const Probe &probe) {
        return probe.words[0] | (probe.words.size() > 1 ? uint64_t(probe.words[1]) << 32 : 0);
      };
      uint64_t was = value(before[k]);
      uint64_t now = value(after[k]);
      snprintf(buf, sizeof buf, " from 0x%llx to 0x%llx", (unsigned long long)was, (unsigned long long)now);
      values = buf;
    }
    snprintf(buf, sizeof buf,
             "front-end reset of lane %d at %lld ps, %lld ps (%.2f of the core period) after core edge "
             "%lld: %s changed%s before the next core edge",
             lanes.front(), (long long)time, (long long)into, double(into) / kCorePs, (long long)cycle,
             before[k].name.c_str(), values.c_str());
    hold_error(buf);
  }
  if (held) {
    printf("[afe] cycle %lld: front-end reset of lane %d at %.2f of the core period, core domain held\n",
           (long long)cycle, lanes.front(), double(into) / kCorePs);
  }
}

// After the fall, the core side keeps its state over the first core edge and is cleared, with the
// FIFO down, from the second. The lane is lost at the first release decided from then on.
void Tb::follow_holds() {
  char buf[300];
  for (HoldWatch &watch : hold_watches) {
    if (watch.done) continue;
    int lane = watch.lane;
    int64_t after = cycle - watch.fall_cycle;
    FifoTap tap = read_fifo_tap(*dut, lane);
    if (tap.available && after == 1 && !tap.up) {
      snprintf(buf, sizeof buf, "lane %d: FIFO down at the first core edge after its front-end reset", lane);
      hold_error(buf);
    }
    if (tap.available && after == 2 && (tap.up || tap.valid || tap.count != 0)) {
      snprintf(buf, sizeof buf,
               "lane %d: FIFO core side not cleared at the second core edge after its front-end reset "
               "(fifo_up %d, fifo_valid %d, fifo_count %u)",
               lane, tap.up, tap.valid, tap.count);
      hold_error(buf);
    }
    // A release decided in cycle D shows its event in cycle D + 3, and the first release that
    // finds the core side cleared is decided from the second edge after the fall
    bool lost = (dut->tb_event_lost >> lane) & 1;
    bool slot_start = dut->tb_sched_run && dut->tb_sched_cycle % kSlotCycles == 0;
    if (after < 2 + kOutputDelay && lost) {
      snprintf(buf, sizeof buf, "lane %d lost at a release decided before its FIFO core side was cleared",
               lane);
      hold_error(buf);
      watch.done = true;
    } else if (after >= 2 + kOutputDelay && slot_start) {
      if (!lost) {
        snprintf(buf, sizeof buf,
                 "lane %d not lost at the first release decided after its FIFO core side was cleared", lane);
        hold_error(buf);
      } else {
        printf("[afe] cycle %lld: lane %d lost %lld cycles after its front-end reset\n", (long long)cycle,
               lane, (long long)after);
      }
      watch.done = true;
    }
  }
}

bool Tb::run() {
  if (scenario_.setup) {
    scenario_.setup(*this);
  }
  printf("[afe] %s: base index %u, phases (ps)", scenario_.name.c_str(), base);
  for (int i = 0; i < kLanes; i++) {
    printf(" %lld", (long long)phase[i]);
  }
  printf(", skews");
  for (int i = 0; i < kLanes; i++) {
    printf(" %d", skew[i]);
  }
  printf("\n");

  // Start in reset with every clock low
  in.rst_n = false;
  in.afe_rst_n.fill(false);
  frame_number.fill(0);
  delivered_frame.fill(-1);
  delivered_cycle.fill(-1);
  for (int i = 0; i < kLanes; i++) {
    drive_frame(i, 0);
    // Hold each front end in reset over two of its clock edges
    async_resets.push_back({phase[i] + 2 * kFramePs + 1000, i, true});
  }
  for (AsyncReset &r : async_resets) {
    r.time = off_edges(r.time);
  }
  model.apply_resets();
  dut->clk = 0;
  dut->afe_frame_clk = 0;
  // Give every asynchronous reset a falling edge, as at power-up
  drive_dut();
  dut->rst_n = 1;
  dut->afe_rst_n = kAllLanes;
  dut->eval();
  drive_dut();
  dut->eval();

  int64_t time = 0;
  int64_t last_progress = 0;
  uint8_t frame_clk = 0;
  bool clk = false;
  while (cycle < scenario_.cycles) {
    // Find the next thing to happen
    int64_t next = (time / (kCorePs / 2) + 1) * (kCorePs / 2);
    for (int i = 0; i < kLanes; i++) {
      int64_t half = kFramePs / 2;
      int64_t t = phase[i] + ((time - phase[i]) >= 0 ? ((time - phase[i]) / half + 1) * half : 0);
      next = std::min(next, t);
    }
    for (const AsyncReset &r : async_resets) {
      if (r.time > time) next = std::min(next, r.time);
    }
    time = next;

    // Front-end resets checked between two core edges: take the core domain just before
    std::vector<int> held_lanes;
    for (const AsyncReset &r : async_resets) {
      if (r.time == time && r.hold_check && r.lane >= 0 && !r.value) held_lanes.push_back(r.lane);
    }
    std::vector<Probe> held_before;
    if (!held_lanes.empty()) {
      dut->eval();
      held_before = core_probes();
      for (int lane : held_lanes) start_hold(lane, time);
    }

    // Asynchronous front-end resets
    for (const AsyncReset &r : async_resets) {
      if (r.time == time) {
        if (r.lane < 0) {
          in.rst_n = r.value;
        } else {
          in.afe_rst_n[r.lane] = r.value;
          reset_log.push_back({time, r.lane, r.value, cycle, frame_number[r.lane]});
        }
        model.apply_resets();
      }
    }

    // Frame clock edges
    bool frame_edge_now = false;
    for (int i = 0; i < kLanes; i++) {
      if (time < phase[i] || (time - phase[i]) % (kFramePs / 2) != 0) continue;
      frame_edge_now = true;
      bool rising = ((time - phase[i]) / (kFramePs / 2)) % 2 == 0;
      if (rising) {
        frame_clk |= uint8_t(1u << i);
        model.frame_edge(i);
      } else {
        frame_clk &= uint8_t(~(1u << i));
        frame_number[i]++;
        drive_frame(i, frame_number[i]);
      }
    }

    // Core clock edges
    bool core_rise = false;
    bool stopped = time >= scenario_.clock_stop_from && time < scenario_.clock_stop_to;
    if (time % (kCorePs / 2) == 0 && !stopped) {
      clk = (time / (kCorePs / 2)) % 2 == 0;
      if (clk) {
        core_rise = true;
        model.core_edge();
      } else {
        in.reacquire = false;
        if (cycle == 4) in.rst_n = true;
        if (scenario_.on_cycle) scenario_.on_cycle(*this, cycle);
        model.apply_resets();
      }
    }

    dut->clk = clk;
    dut->afe_frame_clk = frame_clk;
    drive_dut();
    dut->eval();

    // With the reset applied and no clock edge, the core domain is as it was
    if (!held_lanes.empty()) {
      check_hold(held_before, held_lanes, time, frame_edge_now || time % (kCorePs / 2) == 0);
    }

    if (core_rise) {
      cycle++;
      follow_holds();
      if (!compare()) {
        if (++mismatches_ >= kMaxMismatches) {
          if (!hold_errors.empty()) {
            printf("FAIL %s: %s\n", scenario_.name.c_str(), hold_errors.front().c_str());
            return false;
          }
          printf("FAIL %s: design differs from the reference at cycle %lld\n",
                 scenario_.name.c_str(), (long long)cycle);
          return false;
        }
      }
      if (dut->tb_sched_run) last_progress = cycle;
      if (cycle - last_progress > scenario_.watchdog) {
        printf("FAIL %s: watchdog, no slot delivered for %lld cycles\n", scenario_.name.c_str(),
               (long long)scenario_.watchdog);
        return false;
      }
      if (cycle % 5000 == 0) {
        printf("[afe] cycle %lld: %d slots decided, lanes up %02x\n", (long long)cycle,
               model.stats.decisions, lane_up);
      }
    }
  }

  if (!hold_errors.empty()) {
    printf("FAIL %s: %s\n", scenario_.name.c_str(), hold_errors.front().c_str());
    return false;
  }
  if (mismatches_ > 0) {
    printf("FAIL %s: %d cycles differ from the reference\n", scenario_.name.c_str(), mismatches_);
    return false;
  }

  const Stats &s = model.stats;
  for (int i = 0; i < kLanes; i++) {
    printf("[afe] lane %d: written %d refused %d discarded %d released %d dropped %d fill %d, events "
           "slip %d missing %d lost %d overflow %d silent %d\n",
           i, s.written[i], s.refused[i], s.discarded[i], s.released[i], s.dropped[i],
           s.write_fill[i], seen_slip[i],
           seen_missing[i], seen_lost[i], seen_overflow[i], seen_silent[i]);
  }
  printf("[afe] %d acquisitions, %d slots decided, %lld dead-element samples zeroed\n",
         seen_acquired, s.decisions, (long long)zeroed_dead);
  if (s.decisions == 0) {
    printf("FAIL %s: no slot was ever released\n", scenario_.name.c_str());
    return false;
  }
  if (scenario_.check) {
    std::string why = scenario_.check(*this);
    if (!why.empty()) {
      printf("FAIL %s: %s\n", scenario_.name.c_str(), why.c_str());
      return false;
    }
  }
  printf("PASS %s\n", scenario_.name.c_str());
  return true;
}

// Scenario checks
int total(const std::array<int, kLanes> &counts, uint8_t lanes = kAllLanes) {
  int sum = 0;
  for (int i = 0; i < kLanes; i++) {
    if ((lanes >> i) & 1) sum += counts[i];
  }
  return sum;
}

std::string expect(bool ok, const std::string &why) { return ok ? "" : why; }

std::string all_lanes_up(Tb &tb) {
  return expect(tb.lane_up == kAllLanes, "not every lane up at the end");
}

// Check every front-end reset of a run: each was checked at its fall and reached a release, each
// lost its lane once, and the run kept its one acquisition with no other event
std::string check_held_resets(Tb &tb) {
  if (tb.hold_checks != tb.planned_holds) return std::string("not every front-end reset was checked");
  for (const HoldWatch &watch : tb.hold_watches) {
    if (!watch.done) {
      return "lane " + std::to_string(watch.lane) + " never reached a release after its reset";
    }
  }
  for (int i = 0; i < kLanes; i++) {
    if (tb.seen_lost[i] != tb.hold_resets[i]) {
      return "lane " + std::to_string(i) + " lost " + std::to_string(tb.seen_lost[i]) + " times for " +
             std::to_string(tb.hold_resets[i]) + " resets";
    }
  }
  if (tb.seen_acquired != 1) return std::string("expected one acquisition");
  if (total(tb.seen_overflow) + total(tb.seen_slip) + total(tb.seen_missing) != 0) {
    return std::string("unexpected overflow, slip or missing frame");
  }
  return all_lanes_up(tb);
}

// Skew every lane by up to the largest skew
void random_skews(Tb &tb) {
  for (int i = 0; i < kLanes; i++) tb.skew[i] = int(tb.rng() % (kMaxSkew + 1));
}

// Put a lane two frames late and at the end of its frame, or on time and at the start
void place_lane(Tb &tb, int lane, bool late) {
  tb.skew[lane] = late ? 2 : 0;
  tb.phase[lane] = late ? kFramePs - kCorePs / 4 - 37 * lane : kCorePs / 4 + 41 * lane;
}

// Rising edge of a lane's frame clock, the given number of edges after a time
int64_t frame_edge_after(const Tb &tb, int lane, int64_t time, int edges) {
  return tb.phase[lane] + ((time - tb.phase[lane]) / kFramePs + edges) * kFramePs;
}

std::string clean_run(Tb &tb, uint8_t lanes = kAllLanes) {
  if (tb.seen_acquired == 0) return "never acquired";
  if (total(tb.seen_slip, lanes) || total(tb.seen_missing, lanes) || total(tb.seen_lost, lanes) ||
      total(tb.seen_overflow, lanes) || total(tb.seen_silent, lanes)) {
    return "lane events on a clean run";
  }
  if (total(tb.model.stats.refused) != 0) return "frames refused on a clean run";
  return "";
}

// A lane sends every frame, and every slot after the acquisition released a real one
std::string nothing_lost(Tb &tb, int64_t acquisitions) {
  const Stats &s = tb.model.stats;
  if (tb.seen_acquired != acquisitions) return "unexpected number of acquisitions";
  for (int i = 0; i < kLanes; i++) {
    if (s.released[i] != s.decisions) {
      return "lane " + std::to_string(i) + " released " + std::to_string(s.released[i]) +
             " frames in " + std::to_string(s.decisions) + " slots";
    }
  }
  return "";
}

// Decode the frame each lane delivered in the slot that ends in this cycle, from its samples,
// and check it against the frames its front end presented
void follow_delivery(Tb &tb, int64_t cycle) {
  char buf[300];
  for (int i = 0; i < kLanes; i++) {
    if (!get(tb.dut->tb_sample_valid, i, 1)) continue;
    int channel = int(get(tb.dut->tb_sample_channel, 4 * i, 4));
    if (channel == 0) tb.slot_real[i] = 0;
    if (get(tb.dut->tb_sample_zeroed, i, 1) || channel >= kChannels) continue;
    tb.slot_samples[i][channel] = uint16_t(get(tb.dut->tb_sample_value, 14 * i, 14));
    tb.slot_real[i]++;
    if (channel != kChannels - 1 || tb.slot_real[i] != kChannels) continue;

    // Search the lane's last 256 frames
    int64_t slot_start = cycle - (kChannels - 1);
    int64_t found = -1;
    for (int64_t n = tb.frame_number[i]; n >= 0 && n > tb.frame_number[i] - 256 && found < 0; n--) {
      uint32_t seq = (uint32_t(i) << 24) | uint32_t(n & 0xFFFFFF);
      bool match = true;
      for (int c = 0; c < kChannels && match; c++) match = frame_sample(i, seq, c) == tb.slot_samples[i][c];
      if (match) found = n;
    }
    if (found < 0) {
      snprintf(buf, sizeof buf, "lane %d delivered a frame its front end did not present, in the slot from cycle %lld",
               i, (long long)slot_start);
      tb.hold_error(buf);
      continue;
    }

    // Frames delivered in consecutive slots follow each other
    if (tb.delivered_cycle[i] == slot_start - kSlotCycles && found != tb.delivered_frame[i] + 1) {
      snprintf(buf, sizeof buf, "lane %d delivered frame %lld after frame %lld, in the slot from cycle %lld", i,
               (long long)found, (long long)tb.delivered_frame[i], (long long)slot_start);
      tb.hold_error(buf);
    }
    tb.delivered_frame[i] = found;
    tb.delivered_cycle[i] = slot_start;

    // Nothing presented before a reset is delivered once the lane is lost
    for (ResetPulse &pulse : tb.pulses) {
      if (pulse.lane != i || pulse.lost_cycle < 0 || slot_start < pulse.lost_cycle) continue;
      if (found <= pulse.fall_frame) {
        snprintf(buf, sizeof buf,
                 "lane %d delivered frame %lld in the slot from cycle %lld, presented before its front-end reset "
                 "at %lld ps (frame %lld)",
                 i, (long long)found, (long long)slot_start, (long long)pulse.fall_time,
                 (long long)pulse.fall_frame);
        tb.hold_error(buf);
      }
      if (pulse.rejoin_cycle == slot_start) pulse.first_frame = found;
    }
  }
}

// Note when each pulsed lane is lost and when it comes up again
void follow_pulses(Tb &tb, int64_t cycle) {
  for (ResetPulse &pulse : tb.pulses) {
    int lane = pulse.lane;
    if (pulse.fall_time < 0 || cycle * kCorePs < pulse.fall_time) continue;
    if (pulse.lost_cycle < 0 && get(tb.dut->tb_event_lost, lane, 1)) {
      pulse.lost_cycle = cycle;
      for (const ResetRecord &record : tb.reset_log) {
        if (record.lane == lane && record.time == pulse.fall_time && !record.value) pulse.fall_frame = record.frame;
      }
    } else if (pulse.lost_cycle >= 0 && pulse.rejoin_cycle < 0 && get(tb.dut->tb_lane_up, lane, 1)) {
      pulse.rejoin_cycle = cycle;
      printf("[afe] cycle %lld: lane %d up again, %lld cycles after it was lost\n", (long long)cycle, lane,
             (long long)(cycle - pulse.lost_cycle));
    }
  }
}

std::vector<Scenario> make_scenarios(const std::string &name) {
  std::vector<Scenario> list;

  // Skewed lanes at random phases, with re-acquisitions
  Scenario acquire;
  acquire.name = "acquire";
  acquire.cycles = 9000;
  acquire.setup = random_skews;
  acquire.on_cycle = [](Tb &tb, int64_t cycle) {
    if (cycle == 3500 || cycle == 6203) tb.in.reacquire = true;
  };
  acquire.check = [](Tb &tb) {
    std::string why = clean_run(tb);
    if (!why.empty()) return why;
    if (tb.seen_acquired != 3) return std::string("expected three acquisitions");
    return all_lanes_up(tb);
  };
  list.push_back(acquire);

  // Phases just after and just before a core edge
  Scenario edges = acquire;
  edges.name = "edges";
  edges.setup = [](Tb &tb) {
    for (int i = 0; i < kLanes; i++) {
      int64_t slot = tb.rng() % kSlotCycles;
      int64_t offsets[4] = {21, kCorePs / 2 - 21, kCorePs / 2 + 21, kCorePs - 21};
      tb.phase[i] = slot * kCorePs + offsets[i % 4];
      tb.skew[i] = int(tb.rng() % (kMaxSkew + 1));
    }
  };
  list.push_back(edges);

  // Two frames of skew, early group leading by nearly a frame more in phase
  for (int early_first = 0; early_first < 2; early_first++) {
    Scenario skew;
    skew.name = early_first ? "skew_max_low" : "skew_max_high";
    skew.cycles = 8000;
    skew.setup = [early_first](Tb &tb) {
      for (int i = 0; i < kLanes; i++) place_lane(tb, i, (i < 4) == bool(early_first));
    };
    skew.check = [](Tb &tb) {
      std::string why = clean_run(tb);
      if (!why.empty()) return why;
      return nothing_lost(tb, 1);
    };
    list.push_back(skew);
  }

  // Largest skew with REACQUIRE at random moments
  Scenario skew_reacquire;
  skew_reacquire.name = "skew_reacquire";
  skew_reacquire.cycles = 12000;
  skew_reacquire.setup = [](Tb &tb) {
    bool early_low = tb.rng() % 2;
    for (int i = 0; i < kLanes; i++) place_lane(tb, i, (i < kLanes / 2) != early_low);
  };
  skew_reacquire.on_cycle = [](Tb &tb, int64_t cycle) {
    if (cycle >= 1000 && cycle < 11000 && cycle % 997 == 0) tb.in.reacquire = true;
  };
  skew_reacquire.check = [](Tb &tb) {
    std::string why = clean_run(tb);
    if (!why.empty()) return why;
    if (tb.seen_acquired != 11) return std::string("expected eleven acquisitions");
    return all_lanes_up(tb);
  };
  list.push_back(skew_reacquire);

  // One lane repeats a frame, another skips one
  Scenario slip;
  slip.name = "slip";
  slip.cycles = 6000;
  slip.setup = [](Tb &tb) {
    for (int i = 0; i < kLanes; i++) tb.skew[i] = int(tb.rng() % 2);
  };
  slip.on_frame = [](Tb &, int lane, int64_t n, FrameStim &stim) {
    if (lane == 2 && n >= 200) stim.index = uint8_t(stim.index - 1);
    if (lane == 5 && n >= 250) stim.index = uint8_t(stim.index + 1);
  };
  slip.check = [](Tb &tb) {
    std::string why = clean_run(tb, 0xDB);
    if (!why.empty()) return why;
    if (tb.seen_slip[2] != 1 || total(tb.seen_slip) != 1) return std::string("expected one slip");
    if (tb.seen_missing[5] != 1 || total(tb.seen_missing) != 1) {
      return std::string("expected one missing frame");
    }
    return all_lanes_up(tb);
  };
  list.push_back(slip);

  // Frames not presented
  Scenario missing;
  missing.name = "missing";
  missing.cycles = 6000;
  missing.on_frame = [](Tb &, int lane, int64_t n, FrameStim &stim) {
    if (lane == 4 && n == 180) stim.valid = false;
    if (lane == 6 && n >= 230 && n < 233) stim.valid = false;
  };
  missing.check = [](Tb &tb) {
    std::string why = clean_run(tb, 0xAF);
    if (!why.empty()) return why;
    if (tb.seen_missing[4] != 1 || tb.seen_missing[6] != 3) {
      return std::string("expected one and three missing frames");
    }
    return expect(total(tb.seen_slip) + total(tb.seen_lost) == 0, "unexpected slip or lost");
  };
  list.push_back(missing);

  // A lane jumps far ahead, comes back, and rejoins once no line is in flight
  Scenario lost;
  lost.name = "lost";
  lost.cycles = 9000;
  lost.setup = random_skews;
  lost.on_frame = [](Tb &, int lane, int64_t n, FrameStim &stim) {
    if (lane == 3 && n >= 150 && n < 170) stim.index = uint8_t(stim.index + 100);
    if (lane == 6 && n >= 260 && n < 270) stim.index = uint8_t(stim.index - 40);
  };
  lost.on_cycle = [](Tb &tb, int64_t cycle) {
    if (cycle == 2000) tb.in.idle = false;
    if (cycle == 3800) {
      tb.in.idle = true;
      tb.idle_rise_cycle = cycle;
    }
  };
  lost.check = [](Tb &tb) {
    if (tb.seen_lost[3] != 1 || tb.seen_lost[6] != 1 || total(tb.seen_lost) != 2) {
      return std::string("expected lanes 3 and 6 lost once each");
    }
    if (tb.lane_up != kAllLanes) return std::string("lost lanes did not rejoin");
    if (tb.lane_up_rise[3] < tb.idle_rise_cycle) {
      return std::string("lane 3 rejoined while a line was in flight");
    }
    return expect(total(tb.seen_overflow) == 0, "unexpected overflow");
  };
  list.push_back(lost);

  // Jumps on both sides of the index window, one lane at a time
  Scenario window;
  window.name = "window";
  window.cycles = 9000;
  window.on_frame = [](Tb &, int lane, int64_t n, FrameStim &stim) {
    static const int offsets[8] = {7, 8, 9, 10, -7, -8, -9, -10};
    int64_t start = 150 + 50 * lane;
    if (n >= start && n < start + 12) stim.index = uint8_t(stim.index + offsets[lane]);
  };
  window.check = [](Tb &tb) {
    // A head 8 away is inside the window, 9 away is outside
    for (int i = 0; i < kLanes; i++) {
      bool outside = i == 2 || i == 3 || i == 6 || i == 7;
      if (tb.seen_lost[i] != int(outside)) {
        return "lane " + std::to_string(i) + (outside ? " not lost" : " lost");
      }
    }
    if (total(tb.seen_slip, 0x30) == 0 || total(tb.seen_missing, 0x03) == 0) {
      return std::string("jumps inside the window raised no slip or missing");
    }
    return all_lanes_up(tb);
  };
  list.push_back(window);

  // A lane stuck on one index for more than two index wraps never rejoins
  // until its frames are in sequence again
  Scenario stuck;
  stuck.name = "stuck";
  stuck.cycles = 14000 * kSlotCycles / 16 + 4000;
  stuck.on_frame = [](Tb &tb, int lane, int64_t n, FrameStim &stim) {
    if (lane == kLanes - 1 && n >= 150 && n < 700) stim.index = tb.normal_index(lane, 150);
  };
  stuck.check = [](Tb &tb) {
    const int lane = kLanes - 1;
    if (tb.seen_lost[lane] != 1 || total(tb.seen_lost) != 1) {
      return std::string("expected the stuck lane lost exactly once");
    }
    if (tb.lane_up_rises[lane] != 2) {
      return "the stuck lane came up " + std::to_string(tb.lane_up_rises[lane]) +
             " times, expected at the acquisition and once after it recovered";
    }
    if (tb.lane_up_rise[lane] < 700 * kSlotCycles) {
      return std::string("the stuck lane rejoined before its frames were in sequence");
    }
    // The stuck lane slips before it is lost, and its FIFO fills while the
    // stuck index is just ahead of the cadence
    if (total(tb.seen_missing) != 0 || total(tb.seen_slip, uint8_t(~(1u << lane))) != 0) {
      return std::string("unexpected missing frame, or a slip on another lane");
    }

    // Refused frames of the lost lane mark no line; its slips, loss and refusals while up do
    const Stats &s = tb.model.stats;
    int marking = tb.seen_slip[lane] + tb.seen_lost[lane] + tb.seen_overflow[lane] - s.overflow_down[lane];
    printf("[afe] stuck lane: %d refused frames, %d of them while down, %d marking events\n",
           tb.seen_overflow[lane], s.overflow_down[lane], tb.seen_mark[lane]);
    if (kFifoFrames <= kWindow && s.overflow_down[lane] == 0) {
      return std::string("the lost lane refused no frame");
    }
    if (tb.seen_mark[lane] != marking) {
      return "the stuck lane marked " + std::to_string(tb.seen_mark[lane]) + " times, expected " +
             std::to_string(marking);
    }
    return all_lanes_up(tb);
  };
  list.push_back(stuck);

  // One lane's index disagrees with the others by 20 at acquisition. With
  // eight lanes the first target comes from that lane, so the first search
  // times out without a majority and the second leaves the lane out. A lane
  // that a search holds can refuse a frame on some seeds, which counts as an
  // overflow that marks no line.
  Scenario search;
  search.name = "search_timeout";
  search.cycles = 9000;
  search.setup = random_skews;
  search.on_frame = [](Tb &, int lane, int64_t n, FrameStim &stim) {
    int wrong = kLanes > 2 ? 0 : kLanes - 1;
    if (lane == wrong && n < 300) stim.index = uint8_t(stim.index + 20);
  };
  search.check = [](Tb &tb) {
    int wrong = kLanes > 2 ? 0 : kLanes - 1;
    if (tb.seen_silent[wrong] != 1 || total(tb.seen_silent) != 1) {
      return std::string("expected the disagreeing lane left out once");
    }
    if (tb.seen_acquired != 1) return std::string("expected one acquisition");
    int64_t searches = kLanes > 2 ? 2 : 1;
    if (tb.last_acquired_cycle < searches * kSearchTimeoutCycles) {
      return std::string("acquired before the search timed out");
    }
    if (tb.lane_up_rise[wrong] < 300 * kSlotCycles) {
      return std::string("the disagreeing lane came up before its index agreed");
    }
    if (total(tb.seen_lost) != 0) return std::string("unexpected lost lane");

    // Compare refused frames with the model, each one counted and marking no line
    const Stats &s = tb.model.stats;
    for (int i = 0; i < kLanes; i++) {
      if (s.refused[i] == 0 && tb.seen_overflow[i] == 0) continue;
      printf("[afe] lane %d: %d frames refused during the acquisition, %d overflow pulses, %d marks\n",
             i, s.refused[i], tb.seen_overflow[i], tb.seen_mark[i]);
      if (tb.seen_overflow[i] != s.refused[i]) {
        return std::string("overflow pulses differ from the frames the model refused");
      }
      if (s.overflow_down[i] != s.refused[i] || tb.seen_mark[i] != 0) {
        return std::string("a frame refused during the acquisition marked a line");
      }
      if (tb.overflow_cycle[i] > tb.last_acquired_cycle) {
        return std::string("a frame refused after the acquisition");
      }
    }
    return all_lanes_up(tb);
  };
  list.push_back(search);

  // A lane silent at acquisition, starting later
  Scenario silent;
  silent.name = "silent";
  silent.cycles = 7000;
  silent.on_frame = [](Tb &, int lane, int64_t n, FrameStim &stim) {
    if (lane == 6 && n < 150) stim.valid = false;
  };
  silent.check = [](Tb &tb) {
    if (tb.seen_silent[6] != 1 || total(tb.seen_silent) != 1) {
      return std::string("expected lane 6 silent once");
    }
    if (tb.seen_acquired != 1) return std::string("expected one acquisition");
    if (tb.last_acquired_cycle < kTimeoutCycles) return std::string("acquired before the timeout");
    return expect(tb.lane_up == kAllLanes, "silent lane did not join");
  };
  list.push_back(silent);

  // After a REACQUIRE one lane stays silent and another goes into reset
  // after it has presented, so both are left out at the timeout
  Scenario silent_reset;
  silent_reset.name = "silent_reset";
  silent_reset.cycles = 9000;
  silent_reset.setup = [](Tb &tb) {
    tb.async_resets.push_back({4300 * kCorePs + 250, 2, false});
    tb.async_resets.push_back({6000 * kCorePs + 250, 2, true});
  };
  silent_reset.on_frame = [](Tb &, int lane, int64_t n, FrameStim &stim) {
    if (lane == 6 && n >= 240 && n < 400) stim.valid = false;
  };
  silent_reset.on_cycle = [](Tb &tb, int64_t cycle) {
    if (cycle == 4000) tb.in.reacquire = true;
  };
  silent_reset.check = [](Tb &tb) {
    if (tb.seen_silent[6] != 1 || tb.seen_silent[2] != 1 || total(tb.seen_silent) != 2) {
      return std::string("expected lanes 2 and 6 silent once each");
    }
    if (tb.seen_acquired != 2) return std::string("expected two acquisitions");
    if (tb.last_acquired_cycle < 4000 + kTimeoutCycles) {
      return std::string("acquired before the timeout");
    }
    return expect(tb.lane_up == kAllLanes, "silent lanes did not join");
  };
  list.push_back(silent_reset);

  // A lane runs ahead inside the window until its FIFO overflows
  Scenario overflow;
  overflow.name = "overflow";
  overflow.cycles = 7000;
  overflow.on_frame = [](Tb &, int lane, int64_t n, FrameStim &stim) {
    if (lane == 1 && n >= 150 && n < 170) stim.index = uint8_t(stim.index + 5);
  };
  overflow.check = [](Tb &tb) {
    if (tb.seen_overflow[1] == 0 || total(tb.seen_overflow) != tb.seen_overflow[1]) {
      return std::string("expected overflow on lane 1 only");
    }
    if (tb.seen_overflow[1] != tb.model.stats.refused[1]) {
      return std::string("overflow events do not match refused frames");
    }
    return all_lanes_up(tb);
  };
  list.push_back(overflow);

  // Two lanes refuse frames on consecutive frame edges, each one counted
  Scenario burst;
  burst.name = "overflow_burst";
  burst.cycles = 7000;
  // Hold the core clock for two frame periods while the FIFOs are full, so
  // that two refused frames reach the core side together
  burst.clock_stop_from = 2750 * kCorePs + kCorePs / 2 + 1;
  burst.clock_stop_to = burst.clock_stop_from + 2 * kFramePs;
  burst.on_frame = [](Tb &, int lane, int64_t n, FrameStim &stim) {
    if ((lane == 0 || lane == kLanes - 1) && n >= 150 && n < 180) {
      stim.index = uint8_t(stim.index + kWindow);
    }
  };
  burst.check = [](Tb &tb) {
    const Stats &s = tb.model.stats;
    for (int i : {0, kLanes - 1}) {
      if (s.refused_run_max[i] < 3) {
        return "lane " + std::to_string(i) + " refused at most " +
               std::to_string(s.refused_run_max[i]) + " frames in a row";
      }
      if (tb.seen_overflow[i] != s.refused[i]) {
        return "lane " + std::to_string(i) + ": " + std::to_string(tb.seen_overflow[i]) +
               " overflow events for " + std::to_string(s.refused[i]) + " refused frames";
      }
    }
    if (tb.overflow_back_to_back == 0) {
      return std::string("no two overflow events in consecutive cycles");
    }
    uint8_t burst_lanes = uint8_t(1u | (1u << (kLanes - 1)));
    if (total(tb.seen_overflow, uint8_t(~burst_lanes)) != 0) {
      return std::string("overflow on a lane that kept up");
    }
    printf("[afe] refused in a row: lane 0 %d, lane %d %d, %d events right behind another\n",
           s.refused_run_max[0], kLanes - 1, s.refused_run_max[kLanes - 1],
           tb.overflow_back_to_back);
    return std::string();
  };
  list.push_back(burst);

  // Disabled lanes stay silent whatever they send
  Scenario disabled;
  disabled.name = "disabled";
  disabled.cycles = 8000;
  disabled.setup = [](Tb &tb) { tb.in.lane_enable = 0xB7; };
  disabled.on_frame = [](Tb &, int lane, int64_t n, FrameStim &stim) {
    if (lane == 3) stim.index = uint8_t(n * 37);
    if (lane == 6) stim.valid = n % 5 == 0;
  };
  disabled.on_cycle = [](Tb &tb, int64_t cycle) {
    if (cycle == 5000) {
      tb.in.lane_enable = 0xF7;
      tb.in.reacquire = true;
    }
  };
  disabled.check = [](Tb &tb) {
    std::string why = clean_run(tb, 0xB7);
    if (!why.empty()) return why;
    if (total(tb.seen_slip, 0x48) + total(tb.seen_lost, 0x48) + total(tb.seen_overflow, 0x48) != 0) {
      return std::string("disabled lane raised an event");
    }
    return expect(tb.lane_up == 0xF7, "lane enables not applied at the re-acquisition");
  };
  list.push_back(disabled);

  // Channel map and dead elements
  Scenario dead;
  dead.name = "dead_map";
  dead.cycles = 6000;
  dead.setup = [](Tb &tb) {
    std::vector<uint8_t> order(kElements);
    for (int e = 0; e < kElements; e++) order[e] = uint8_t(e);
    std::shuffle(order.begin(), order.end(), tb.rng);
    for (int e = 0; e < kElements; e++) tb.in.channel_map[e] = order[e];
    for (int k = 0; k < 20; k++) tb.in.dead_mask[tb.rng() % kElements] = true;
  };
  dead.on_cycle = [](Tb &tb, int64_t cycle) {
    if (cycle == 3000) {
      tb.in.dead_mask.fill(false);
      tb.in.dead_mask[tb.in.channel_map[0]] = true;
      tb.in.dead_mask[tb.in.channel_map[127]] = true;
      tb.in.dead_mask[tb.in.channel_map[77]] = true;
    }
  };
  dead.check = [](Tb &tb) {
    std::string why = clean_run(tb);
    if (!why.empty()) return why;
    return expect(tb.zeroed_dead > 1000, "too few dead-element samples zeroed");
  };
  list.push_back(dead);

  // REACQUIRE in every phase of an acquisition
  Scenario reacquire;
  reacquire.name = "reacquire";
  reacquire.cycles = 12000;
  reacquire.setup = random_skews;
  reacquire.on_cycle = [](Tb &tb, int64_t cycle) {
    // During the run, the wait, the search, the start and one slot apart
    static const int64_t at[] = {2500, 2503, 2540, 4001, 6007, 6008, 8013, 10000};
    for (int64_t c : at) {
      if (cycle == c) tb.in.reacquire = true;
    }
    if (cycle == 6007) tb.in.lane_enable = 0x7E;
    if (cycle == 8013) tb.in.lane_enable = 0xFF;
  };
  reacquire.check = [](Tb &tb) {
    std::string why = clean_run(tb);
    if (!why.empty()) return why;
    if (tb.seen_acquired < 5) return std::string("too few acquisitions");
    return all_lanes_up(tb);
  };
  list.push_back(reacquire);

  // Core reset in mid-traffic, released just before a frame edge of lane 0
  Scenario core_reset;
  core_reset.name = "core_reset";
  core_reset.cycles = 9000;
  core_reset.on_cycle = [](Tb &tb, int64_t cycle) {
    if (cycle == 3000) tb.in.rst_n = false;
    if (cycle > 3010 && !tb.in.rst_n) {
      // Release on the last core cycle before lane 0 samples a frame
      int64_t fall = cycle * kCorePs + kCorePs / 2;
      int64_t to_edge = (tb.phase[0] - fall) % kFramePs;
      if (to_edge < 0) to_edge += kFramePs;
      if (to_edge < kCorePs) tb.in.rst_n = true;
    }
    if (cycle == 6000) tb.in.rst_n = false;
    if (cycle == 6001) tb.in.rst_n = true;
  };
  core_reset.check = [](Tb &tb) {
    std::string why = clean_run(tb);
    if (!why.empty()) return why;
    if (tb.seen_acquired != 3) return std::string("expected an acquisition after each reset");
    return all_lanes_up(tb);
  };
  list.push_back(core_reset);

  // Front-end resets in mid-traffic, each released just before a frame edge
  Scenario fe_reset;
  fe_reset.name = "fe_reset";
  fe_reset.cycles = 10000;
  fe_reset.setup = [](Tb &tb) {
    int64_t at = 3000 * kCorePs + 400;
    tb.async_resets.push_back({at, 2, false});
    int64_t edge = frame_edge_after(tb, 2, at, 4);
    tb.async_resets.push_back({edge - 150, 2, true});
    // Every front end at once, short pulse
    int64_t all = 6500 * kCorePs + 300;
    for (int i = 0; i < kLanes; i++) {
      tb.async_resets.push_back({all + 11 * i, i, false});
      int64_t release = frame_edge_after(tb, i, all, 2) - 90;
      tb.async_resets.push_back({release, i, true});
    }
  };
  fe_reset.check = [](Tb &tb) {
    if (tb.seen_lost[2] != 2) return std::string("lane 2 not lost at each of its resets");
    if (total(tb.seen_lost) != 9) return std::string("expected every lane lost once more");
    if (tb.seen_acquired != 2) return std::string("expected a re-acquisition after all lanes were lost");
    if (total(tb.seen_overflow) + total(tb.seen_slip) != 0) {
      return std::string("unexpected overflow or slip");
    }
    return all_lanes_up(tb);
  };
  list.push_back(fe_reset);

  // Front-end resets that fall at several fractions of the core period, between two core edges,
  // while the lane is up and delivering frames. Nothing in the core domain changes before the
  // next core edge, the FIFO core side is cleared from the second, and the lane is lost at the
  // first release decided from then on, once per reset, and rejoins.
  Scenario midcycle;
  midcycle.name = "fe_reset_midcycle";
  midcycle.cycles = 10000;
  midcycle.setup = [](Tb &tb) {
    random_skews(tb);
    std::vector<double> fractions = {0.03, 0.14, 0.26, 0.37, 0.48, 0.59, 0.71, 0.83, 0.95};
    // Cycles from the fall to the next release decision: 0 and 1 decide while the core side
    // still holds its state, 2 is the first decision that finds it cleared
    std::vector<int> before_decision = {0, 1, 2, 3, 0, 1, 2, 7, 15};
    std::shuffle(fractions.begin(), fractions.end(), tb.rng);
    std::shuffle(before_decision.begin(), before_decision.end(), tb.rng);
    std::vector<int> lanes(kLanes);
    for (int i = 0; i < kLanes; i++) lanes[i] = i;
    std::shuffle(lanes.begin(), lanes.end(), tb.rng);
    for (size_t k = 0; k < fractions.size(); k++) {
      int lane = lanes[k % kLanes];
      int64_t jitter = int64_t(tb.rng() % 41) - 20;
      tb.hold_plan.push_back({2600 + 800 * int64_t(k), lane, fractions[k], jitter, before_decision[k]});
      tb.planned_holds++;
      tb.hold_resets[lane]++;
    }
  };
  midcycle.on_cycle = [](Tb &tb, int64_t cycle) {
    for (const PlannedHold &plan : tb.hold_plan) {
      if (plan.plan_cycle != cycle) continue;
      // The outputs of cycle n show the slot position of the release decided in cycle n - 3
      if (!tb.dut->tb_sched_run) continue;
      int64_t position = tb.dut->tb_sched_cycle % kSlotCycles;
      int64_t decision = cycle - position - kOutputDelay;
      while (decision - plan.before_decision <= cycle) decision += kSlotCycles;
      int64_t fall_cycle = decision - plan.before_decision;
      int64_t at = tb.off_edges(fall_cycle * kCorePs + int64_t(plan.fraction * kCorePs) + plan.jitter_ps);
      AsyncReset fall{at, plan.lane, false};
      fall.hold_check = true;
      tb.async_resets.push_back(fall);
      int64_t release = tb.off_edges(frame_edge_after(tb, plan.lane, at, 3) - 150);
      tb.async_resets.push_back({release, plan.lane, true});
    }
  };
  midcycle.check = [](Tb &tb) {
    return check_held_resets(tb);
  };
  list.push_back(midcycle);

  // Front-end reset pulses of an up lane whose FIFO holds frames: shorter than a core period and
  // lying between two core edges, so that no edge sees the pin low, or about a period long
  // across one edge. Each one empties the FIFO and loses the lane at its next release, and the
  // lane rejoins with frames presented after the reset.
  Scenario short_pulse;
  short_pulse.name = "fe_reset_short";
  short_pulse.cycles = 10000;
  short_pulse.setup = [](Tb &tb) {
    random_skews(tb);
    // Width (ps) and the core edges that see the pin low
    std::vector<std::pair<int64_t, int>> shapes = {{300, 0}, {300, 0}, {600, 0},  {900, 0},
                                                   {900, 0}, {1500, 1}, {1666, 1}, {1800, 1}};
    std::vector<int> before_decision = {0, 1, 2, 3, 5, 9, 12, 15};
    std::shuffle(shapes.begin(), shapes.end(), tb.rng);
    std::shuffle(before_decision.begin(), before_decision.end(), tb.rng);
    std::vector<int> lanes(kLanes);
    for (int i = 0; i < kLanes; i++) lanes[i] = i;
    std::shuffle(lanes.begin(), lanes.end(), tb.rng);

    // Keep both pin changes 60 ps clear of the core edges, which allows for off_edges
    const int64_t margin = 60;
    for (size_t k = 0; k < shapes.size(); k++) {
      int64_t width = shapes[k].first;
      int edges = shapes[k].second;
      int64_t low = std::max(margin, edges * kCorePs - width + margin);
      int64_t high = std::min(kCorePs - margin, (edges + 1) * kCorePs - width - margin);
      int64_t offset = low + int64_t(tb.rng() % uint32_t(high - low + 1));
      ResetPulse pulse{2600 + 800 * int64_t(k), lanes[k % kLanes], width, edges, double(offset) / kCorePs,
                       before_decision[k]};
      tb.pulses.push_back(pulse);
      tb.planned_holds++;
      tb.hold_resets[pulse.lane]++;
    }
  };
  short_pulse.on_cycle = [](Tb &tb, int64_t cycle) {
    follow_delivery(tb, cycle);
    follow_pulses(tb, cycle);
    for (ResetPulse &pulse : tb.pulses) {
      if (pulse.plan_cycle != cycle) continue;
      if (!tb.dut->tb_sched_run) {
        tb.hold_error("lane " + std::to_string(pulse.lane) + ": no release cadence to place its reset pulse on");
        continue;
      }

      // Fall the given number of cycles before a release decision
      int64_t position = tb.dut->tb_sched_cycle % kSlotCycles;
      int64_t decision = cycle - position - kOutputDelay;
      while (decision - pulse.before_decision <= cycle) decision += kSlotCycles;
      int64_t fall_cycle = decision - pulse.before_decision;
      pulse.fall_time = tb.off_edges(fall_cycle * kCorePs + int64_t(pulse.fraction * kCorePs));
      pulse.rise_time = tb.off_edges(pulse.fall_time + pulse.width_ps);
      AsyncReset fall{pulse.fall_time, pulse.lane, false};
      fall.hold_check = true;
      tb.async_resets.push_back(fall);
      tb.async_resets.push_back({pulse.rise_time, pulse.lane, true});

      // Refuse a pulse that does not lie as intended against the core edges
      int edges = int(pulse.rise_time / kCorePs - pulse.fall_time / kCorePs);
      char buf[300];
      snprintf(buf, sizeof buf,
               "lane %d: reset pulse from %lld to %lld ps (%.2f of the core period) spans %d core edges, "
               "expected %d",
               pulse.lane, (long long)pulse.fall_time, (long long)pulse.rise_time,
               double(pulse.fall_time % kCorePs) / kCorePs, edges, pulse.edges_low);
      if (edges != pulse.edges_low || pulse.fall_time % kCorePs == 0 || pulse.rise_time % kCorePs == 0) {
        tb.hold_error(buf);
      } else {
        printf("[afe] cycle %lld: lane %d reset for %lld ps from %lld ps, %.2f of the core period, across %d "
               "core edges, %d cycles before a release decision\n",
               (long long)cycle, pulse.lane, (long long)(pulse.rise_time - pulse.fall_time),
               (long long)pulse.fall_time, double(pulse.fall_time % kCorePs) / kCorePs, edges,
               pulse.before_decision);
      }
    }
  };
  short_pulse.check = [](Tb &tb) {
    for (const ResetPulse &pulse : tb.pulses) {
      std::string lane = "lane " + std::to_string(pulse.lane);
      if (pulse.fall_time < 0) return lane + ": its reset pulse was never placed";

      // Count the core edges that saw the pin low, as applied
      const ResetRecord *fall = nullptr;
      const ResetRecord *rise = nullptr;
      for (const ResetRecord &record : tb.reset_log) {
        if (record.lane != pulse.lane) continue;
        if (record.time == pulse.fall_time && !record.value) fall = &record;
        if (record.time == pulse.rise_time && record.value) rise = &record;
      }
      if (!fall || !rise) return lane + ": its reset pulse was not applied";
      if (rise->cycle - fall->cycle != pulse.edges_low) {
        return lane + ": reset pulse of " + std::to_string(pulse.rise_time - pulse.fall_time) + " ps seen low by " +
               std::to_string(rise->cycle - fall->cycle) + " core edges, expected " +
               std::to_string(pulse.edges_low);
      }
      if (pulse.lost_cycle < 0) return lane + " not lost after its reset pulse";
      if (pulse.rejoin_cycle < 0) return lane + " did not rejoin after its reset pulse";
      if (pulse.first_frame < 0) return lane + " delivered no frame in the slot it rejoined with";
      printf("[afe] lane %d: pulse of %lld ps, lost at cycle %lld, rejoined at cycle %lld with frame %lld, "
             "last frame before the reset %lld\n",
             pulse.lane, (long long)(pulse.rise_time - pulse.fall_time), (long long)pulse.lost_cycle,
             (long long)pulse.rejoin_cycle, (long long)pulse.first_frame, (long long)pulse.fall_frame);
    }
    return check_held_resets(tb);
  };
  list.push_back(short_pulse);

  // Frames presented right after each reset ends, and a core clock that
  // stops while the core reset is released, so the write side leaves reset first
  Scenario first;
  first.name = "first_frame";
  first.cycles = 9000;
  first.clock_stop_from = 3000 * kCorePs + kCorePs / 2 + 1;
  first.clock_stop_to = first.clock_stop_from + 12 * kFramePs;
  first.setup = [](Tb &tb) {
    random_skews(tb);
    // Core reset asserted and released while its clock is stopped
    tb.async_resets.push_back({3000 * kCorePs + kCorePs / 2 + 300, -1, false});
    tb.async_resets.push_back({3000 * kCorePs + kCorePs / 2 + 2 * kFramePs, -1, true});
    // Each front end released 60 ps before one of its frame edges
    for (int i = 0; i < kLanes; i++) {
      int64_t at = (6000 + 97 * i) * kCorePs + 200;
      int64_t edge = frame_edge_after(tb, i, at, 3);
      tb.async_resets.push_back({at, i, false});
      tb.async_resets.push_back({edge - 60, i, true});
    }
  };
  first.check = [](Tb &tb) {
    if (tb.seen_acquired != 2) return std::string("expected an acquisition after the core reset");
    if (total(tb.seen_lost) != kLanes) return std::string("expected every lane lost at its reset");
    int discarded = total(tb.model.stats.discarded);
    if (discarded < kLanes * 10) return std::string("frames during the core reset were not discarded");
    if (total(tb.seen_overflow) + total(tb.seen_slip) != 0) {
      return std::string("unexpected overflow or slip");
    }
    return all_lanes_up(tb);
  };
  list.push_back(first);

  // Every lane lost at once
  Scenario all_lost;
  all_lost.name = "all_lost";
  all_lost.cycles = 7000;
  all_lost.on_frame = [](Tb &, int, int64_t n, FrameStim &stim) {
    if (n >= 150) stim.index = uint8_t(stim.index + 128);
  };
  all_lost.check = [](Tb &tb) {
    if (total(tb.seen_lost) != kLanes) return std::string("expected every lane lost once");
    if (tb.seen_acquired != 2) return std::string("expected a re-acquisition");
    return all_lanes_up(tb);
  };
  list.push_back(all_lost);

  // Random faults on random lanes
  Scenario random;
  random.name = "random";
  random.cycles = 20000;
  random.watchdog = 6000;
  random.setup = random_skews;
  random.on_frame = [](Tb &tb, int, int64_t n, FrameStim &stim) {
    if (n < 120) return;
    uint32_t r = tb.rng() % 1000;
    if (r < 4) stim.valid = false;
    else if (r < 7) stim.index = uint8_t(stim.index + 1 + tb.rng() % 9);
    else if (r < 10) stim.index = uint8_t(stim.index - 1 - tb.rng() % 9);
    else if (r < 11) stim.index = uint8_t(tb.rng());
  };
  random.on_cycle = [](Tb &tb, int64_t cycle) {
    if (cycle % 1500 == 0) tb.in.idle = !tb.in.idle;
    if (cycle == 11111) tb.in.reacquire = true;
  };
  random.check = [](Tb &tb) {
    int events = total(tb.seen_slip) + total(tb.seen_missing) + total(tb.seen_lost);
    return expect(events > 10, "random faults raised too few events");
  };
  list.push_back(random);

  std::vector<Scenario> chosen;
  for (const Scenario &s : list) {
    if (s.name == name) chosen.push_back(s);
  }
  return chosen;
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  std::string test = "acquire";
  uint32_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!strncmp(argv[i], "+seed=", 6)) seed = uint32_t(strtoul(argv[i] + 6, nullptr, 0));
  }

  std::string name = "afe_" + test + "_" + std::to_string(seed);
  std::vector<Scenario> scenarios = make_scenarios(test);
  if (scenarios.empty()) {
    printf("FAIL %s: no test named %s\n", name.c_str(), test.c_str());
    return 1;
  }
  Scenario scenario = scenarios.front();
  scenario.name = name;
  Tb tb(context.get(), scenario, seed);
  bool ok = tb.run();
  tb.dut->final();
  return ok ? 0 : 1;
}
