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

// A reset pin change at any time; lane -1 is the core reset
struct AsyncReset {
  int64_t time;
  int lane;
  bool value;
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

 private:
  void drive_frame(int lane, int64_t n);
  void drive_dut();
  bool compare();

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
  std::array<int64_t, kLanes> frame_number{};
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

    // Asynchronous front-end resets
    for (const AsyncReset &r : async_resets) {
      if (r.time == time) {
        if (r.lane < 0) {
          in.rst_n = r.value;
        } else {
          in.afe_rst_n[r.lane] = r.value;
        }
        model.apply_resets();
      }
    }

    // Frame clock edges
    for (int i = 0; i < kLanes; i++) {
      if (time < phase[i] || (time - phase[i]) % (kFramePs / 2) != 0) continue;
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

    if (core_rise) {
      cycle++;
      if (!compare()) {
        if (++mismatches_ >= kMaxMismatches) {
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
