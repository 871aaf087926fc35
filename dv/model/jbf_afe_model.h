// Receive front reference model

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <utility>

// A unit bench sets its lanes and channels in its own afe_build.h, which is
// found through the include path of its build, so that every file of that
// build sees the same configuration. The top-level testbench has none and
// gets the full configuration.
#if __has_include(<afe_build.h>)
#include <afe_build.h>
#endif

namespace afe {

// The full build by default; a smaller build sets these in its afe_build.h
#ifndef AFE_LANES
#define AFE_LANES 8
#endif
#ifndef AFE_CHANNELS
#define AFE_CHANNELS 16
#endif

constexpr int kLanes = AFE_LANES;
constexpr int kChannels = AFE_CHANNELS;
constexpr uint8_t kAllLanes = uint8_t((1u << kLanes) - 1);
constexpr int kMapLaneStride = 16;
constexpr int kElements = 128;
constexpr int kFifoFrames = kChannels < 16 ? 16 : 8;
constexpr int kWindow = 8;
constexpr int kSlotCycles = kChannels;
constexpr int kRoundCycles = 4 * kSlotCycles;
constexpr int kTimeoutCycles = 64 * kSlotCycles;
constexpr int kStartCycles = 2 * kSlotCycles;
constexpr int kSearchTimeoutCycles = 4 * kSlotCycles + 16;
constexpr int kOutputDelay = 3;
constexpr int kOverflowDelay = 6;
// Expected heads a lost lane drops before the one it rejoins with
constexpr int kRejoinRun = 3;

// Sample value of channel c of the frame presented as number seq on a lane
inline uint16_t frame_sample(int lane, uint32_t seq, int channel) {
  uint32_t x = seq * 0x9E3779B1u ^ (uint32_t(lane) << 20) ^ (uint32_t(channel) * 0x85EBCA6Bu);
  x ^= x >> 15;
  x *= 0x2C1B3C6Du;
  x ^= x >> 12;
  return uint16_t(x & 0x3FFF);
}

// Everything the harness drives, shared by the model and the design
struct Inputs {
  bool rst_n = false;
  std::array<bool, kLanes> afe_rst_n{};
  std::array<bool, kLanes> frame_valid{};
  std::array<uint8_t, kLanes> frame_index{};
  std::array<uint32_t, kLanes> frame_seq{};
  std::array<uint8_t, kElements> channel_map{};
  std::array<bool, kElements> dead_mask{};
  uint8_t lane_enable = 0xFF;
  bool reacquire = false;
  bool idle = true;
};

// Registered outputs of one lane
struct Lane {
  bool out_valid = false;
  bool out_zeroed = false;
  bool out_dead = false;
  int out_channel = 0;
  uint16_t out_sample = 0;
  uint32_t out_seq = 0;  // sequence number of the frame on the output
};

struct Events {
  uint8_t slip = 0, missing = 0, lost = 0, overflow = 0, silent = 0;
  uint8_t mark = 0;  // lane events that mark the line in flight
  bool acquired = false;
  bool operator==(const Events &o) const {
    return slip == o.slip && missing == o.missing && lost == o.lost && overflow == o.overflow &&
           silent == o.silent && mark == o.mark && acquired == o.acquired;
  }
};

struct Sched {
  bool run = false;
  int cycle = 0;
  int round = 0;
};

// Counts of what the model saw, for the scenario checks
struct Stats {
  std::array<int, kLanes> written{}, refused{}, discarded{}, released{}, dropped{};
  std::array<int, kLanes> slip{}, missing{}, lost{}, overflow{}, silent{};
  // Refused frames of a lane that was not up, which mark no line
  std::array<int, kLanes> overflow_down{};
  std::array<int, kLanes> write_fill{};
  // Refused frames on consecutive frame clock edges, now and at most
  std::array<int, kLanes> refused_run{}, refused_run_max{};
  int acquired = 0;
  int decisions = 0;
};

enum class Phase { Reset, Start, Wait, Search, Slack, Run };

class Model {
 public:
  explicit Model(const Inputs &in);

  // Follow the reset pins; call after any of them may have changed
  void apply_resets();
  // Rising edge of a frame clock
  void frame_edge(int lane);
  // Rising edge of the core clock
  void core_edge();

  const Lane &lane(int i) const { return out_lanes_[i]; }
  const Events &events() const { return out_events_; }
  const Sched &sched() const { return out_sched_; }
  uint8_t lane_up() const { return out_lane_up_; }
  Phase phase() const { return phase_; }
  uint8_t expected() const { return expected_; }
  // First cycle of the current wait; timeouts fall every kTimeoutCycles from it
  int64_t wait_first() const { return wait_first_; }
  Stats stats;

 private:
  struct Entry {
    uint8_t index;
    uint32_t seq;
    int64_t visible;  // first core cycle in which the core side sees it
  };

  // One lane's FIFO, tracked by the edges of both clocks. A core reset clears
  // both sides at once. A front-end reset clears the write side at once and
  // the core side on the second core edge after the pin falls.
  struct Fifo {
    // Reset pins and the write side
    bool afe_pin_high = false;
    int64_t afe_rise_edge = -8;  // core edges before the front-end pin last rose
    bool pins_high = false;  // both pins high
    bool started = false;    // both resets released
    int frame_edges_since_pins = 0;
    bool write_out = false;
    int frame_edges_since_release = 0;
    int64_t write_count = 0;
    int64_t read_seen[2] = {0, 0};
    // Core side, as it is in the current core cycle
    bool read_out = false;
    int64_t read_release_edge = -1;  // core edge at which the core side leaves reset
    std::deque<int64_t> clear_edges;  // core edges at which a front-end reset clears it
    int64_t up_edge = -1;
    int64_t read_count = 0;
    // Frames in the FIFO, each visible to the core side from its own cycle
    std::deque<Entry> entries;
  };

  enum class Role { Off, Acquire, Up, Lost };

  struct LaneState {
    Role role = Role::Off;
    bool presented = false;
    bool settled = false;
    bool slip_pending = false;
    int run = 0;  // releases in a row that found a lost lane's head expected
    bool head_valid_q = false;
    uint8_t head_q = 0;
    bool ahead_q = false;
    bool equal_q = false;
  };

  // Internal view of one cycle, before the three output registers
  struct Stage {
    bool run = false;
    int cycle = 0;
    int round = 0;
    std::array<bool, kLanes> zero{};
    std::array<uint32_t, kLanes> seq{};
    Events events{};
    uint8_t lane_up = 0;
  };

  bool fifo_up(int i, int64_t cycle) const;
  int visible_count(int i, int64_t cycle) const;
  void pop(int i, bool released);
  void clear_write_side(int i);
  void clear_core_side(int i);
  void start_fifo(int i);
  void fifo_core_edge();
  void core_cycle();
  void clear_core();
  void start_wait(uint8_t lanes);
  void decide(int64_t cycle, Stage &stage);
  void drop_between(int64_t cycle);
  void timeout(Stage &stage);

  const Inputs &in_;
  std::array<Fifo, kLanes> fifos_{};
  std::array<LaneState, kLanes> lanes_{};

  // Core domain
  int64_t edge_ = 0;
  bool core_pin_high_ = false;
  int64_t core_release_edge_ = -1;
  Phase phase_ = Phase::Reset;
  uint8_t lane_set_ = 0;
  bool reacquire_q_ = false;
  bool idle_q_ = false;
  bool restart_q_ = false;
  int64_t wait_first_ = 0;
  int64_t search_first_ = 0;
  bool target_valid_ = false;
  uint8_t target_ = 0;
  bool target_written_q_ = false;
  int first_lane_ = 0;
  int64_t first_decision_ = 0;
  uint8_t expected_ = 0;
  uint8_t lane_up_ = 0;
  std::array<bool, kLanes> frame_zero_{};
  std::array<uint32_t, kLanes> frame_seq_{};

  // Output pipeline
  std::deque<Stage> stages_;
  std::array<int, kLanes> element_q_{};
  std::deque<std::pair<int64_t, uint8_t>> overflow_due_;
  std::array<int64_t, kLanes> overflow_last_due_{};
  std::array<Lane, kLanes> out_lanes_{};
  Events out_events_{};
  Sched out_sched_{};
  uint8_t out_lane_up_ = 0;
};

}  // namespace afe
