// Receive front reference model

#pragma once

#include <array>
#include <cstdint>

namespace afe {

// The full build by default; a smaller build sets these when compiling
#ifndef AFE_LANES
#define AFE_LANES 8
#endif
#ifndef AFE_CHANNELS
#define AFE_CHANNELS 16
#endif

constexpr int kLanes = AFE_LANES;
constexpr int kChannels = AFE_CHANNELS;
constexpr uint8_t kAllLanes = uint8_t((1u << kLanes) - 1);
// Lane-channel slots of the channel map are numbered lane x 16 + channel
constexpr int kMapLaneStride = 16;
constexpr int kElements = 128;
// Builds with fewer than 16 channels double the FIFO
constexpr int kFifoFrames = kChannels < 16 ? 16 : 8;
constexpr int kPtrMask = 2 * kFifoFrames - 1;
constexpr int kWindow = 8;
constexpr int kAcqKeep = 1;
constexpr int kSlotCycles = kChannels;
constexpr int kRoundCycles = 4 * kSlotCycles;
constexpr int kTimeoutCycles = 64 * kSlotCycles;
constexpr int kStartCycles = 2 * kSlotCycles;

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

struct Frame {
  uint8_t index = 0;
  uint32_t seq = 0;
};

// One lane's FIFO across its two clock domains
struct Fifo {
  // Write side
  bool wr_meta = false, wr_ready = false;      // write side leaving reset
  bool wr_far_meta = false, wr_far_up = false; // core side seen out of reset
  int wr_ptr = 0, wr_rd_meta = 0, wr_rd_ptr = 0;
  bool overflow_toggle = false;
  std::array<Frame, kFifoFrames> mem{};
  // Core side
  bool rd_meta = false, rd_ready = false;
  bool rd_far_meta = false, rd_up = false;
  int rd_ptr = 0, rd_wr_meta = 0, rd_wr_ptr = 0;
  bool overflow_meta = false, overflow_sync = false, overflow_seen = false, overflow_pulse = false;

  bool valid() const { return rd_up && rd_ptr != rd_wr_ptr; }
  int count() const { return rd_up ? ((rd_wr_ptr - rd_ptr) & kPtrMask) : 0; }
  const Frame &head() const { return mem[rd_ptr & (kFifoFrames - 1)]; }
};

enum class Phase { Init, Wait, Search, Start, Run };
enum class LaneState { Off, Acq, Up, Lost };

struct Lane {
  LaneState state = LaneState::Off;
  bool seen = false;
  bool settled = false;
  bool slip_pending = false;
  bool ahead = false, at_target = false;
  uint8_t head = 0;
  bool ev_slip = false, ev_missing = false, ev_lost = false, ev_overflow = false, ev_silent = false;
  uint32_t frame_seq = 0;
  bool frame_zero = true;
  bool s1_valid = false, s1_zero = true;
  int s1_channel = 0;
  int s1_element = 0;
  uint16_t s1_sample = 0;
  // Output register
  bool out_valid = false, out_zeroed = false, out_dead = false;
  int out_channel = 0;
  uint16_t out_sample = 0;
};

struct Events {
  uint8_t slip = 0, missing = 0, lost = 0, overflow = 0, silent = 0;
  bool acquired = false;
  bool operator==(const Events &o) const {
    return slip == o.slip && missing == o.missing && lost == o.lost && overflow == o.overflow &&
           silent == o.silent && acquired == o.acquired;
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
  // Largest fill the write side saw when a frame arrived
  std::array<int, kLanes> write_fill{};
  int acquired = 0;
  int decisions = 0;
};

class Model {
 public:
  explicit Model(const Inputs &in) : in_(in) { reset_core(); }

  // Clear whatever the current reset levels hold in reset
  void apply_resets();
  // Rising edge of a frame clock
  void frame_edge(int lane);
  // Rising edge of the core clock
  void core_edge();

  const Lane &lane(int i) const { return lanes_[i]; }
  const Fifo &fifo(int i) const { return fifos_[i]; }
  const Events &events() const { return out_events_; }
  const Sched &sched() const { return out_sched_; }
  uint8_t lane_up() const { return out_lane_up_; }
  Phase phase() const { return phase_; }
  uint8_t expected() const { return expected_; }
  Stats stats;

 private:
  void reset_core();

  const Inputs &in_;
  std::array<Fifo, kLanes> fifos_{};
  std::array<Lane, kLanes> lanes_{};

  Phase phase_ = Phase::Init;
  bool reacquire_q_ = false, idle_q_ = false;
  int timer_ = 0;
  uint8_t target_ = 0;
  bool target_valid_ = false, target_hold_ = false;
  int start_count_ = 0;
  uint8_t expected_ = 0;
  bool run_ = false;
  int cycle_ = 0, round_ = 0;
  bool decide_ = false, first_decide_ = false;
  int channel_ = 0;
  bool sample_valid_ = false;

  bool acquired_q_ = false;
  Events event_q_{}, out_events_{};
  uint8_t lane_up_q_ = 0, out_lane_up_ = 0;
  Sched sched_d1_{}, sched_d2_{}, out_sched_{};
};

}  // namespace afe
