// Top-level testbench environment

#pragma once

#include <cstdint>
#include <array>
#include <cstdarg>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vjbf_top.h"
#include "verilated.h"

#include "../model/jbf_afe_model.h"
#include "../model/jbf_packet.h"
#include "tb_frontend.h"

namespace tb {

// Time base: one core cycle is 96 ticks, one frame period 16 core cycles
constexpr int64_t kCoreTicks = 96;
constexpr int64_t kFrameTicks = 16 * kCoreTicks;
constexpr int64_t kFineTicks = 12;
constexpr int kLanes = 8;
constexpr int kChannels = 16;
constexpr int kElements = 128;
static_assert(afe::kLanes == kLanes && afe::kChannels == kChannels,
              "the receive-front model is built for another configuration");

struct WatchdogExpired : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// One element's pulser activity, as seen on the pins
struct PulseEvent {
  uint64_t cycle;
  int level;  // 0 off, 1 positive, 2 negative
};

struct Firing {
  uint64_t first_edge_cycle = 0;
  uint64_t last_change_cycle = 0;
  std::vector<int64_t> edge_cycle;  // first non-off cycle per element, -1 if silent
  std::vector<std::vector<PulseEvent>> events;
  bool closed = false;
  EchoTiming echo;  // when the front ends received its echoes
};

class Env {
 public:
  Env(VerilatedContext* context, uint64_t seed);
  ~Env();

  Vjbf_top* top;
  VerilatedContext* context;
  std::mt19937_64 rng;
  FrontEnds frontends;

  uint64_t cycle_count = 0;
  int64_t now = 0;
  uint64_t watchdog_cycles = 2000000;

  // Clocking
  void cycle(uint64_t count = 1);
  void run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  void set_lane_phase(int lane, int64_t ticks);
  int64_t lane_phase(int lane) const { return lane_phase_[lane]; }

  // Resets
  void set_core_reset(bool asserted);
  void set_lane_reset(int lane, bool asserted);
  bool core_in_reset() const { return !top->rst_n; }
  void power_on_reset();

  // APB through the register header
  uint32_t read(uint32_t address, bool* slverr = nullptr, unsigned* waits = nullptr);
  bool write(uint32_t address, uint32_t data, unsigned strobe = 0xF, unsigned* waits = nullptr);
  uint64_t apb_transfers = 0;
  bool apb_completed(uint32_t* data, bool* slverr) const {
    if (!apb_done_) return false;
    *data = apb_rdata_;
    *slverr = apb_slverr_;
    return true;
  }

  // Stream sink
  double ready_probability = 1.0;
  unsigned ready_burst_low = 0;
  jbf::PacketParser parser;
  std::vector<std::string> stream_errors;
  std::function<void(const jbf::Packet&)> on_packet;

  // Pulsers
  std::vector<Firing> firings;
  std::vector<std::string> pulse_errors;
  uint64_t pulse_quiet_close = 3000;
  std::function<void(const Firing&)> on_firing;
  // Called at a firing's first edge, before its elements fire into the scene
  std::function<void(const Firing&)> on_firing_open;
  bool pulses_active() const;

  // Receive front predicted from its specification, fed with the same pins and edges
  afe::Inputs afe_inputs;
  afe::Model afe_model{afe_inputs};
  uint64_t afe_acquisitions = 0;    // acquisitions the model has completed
  int64_t afe_round0_cycle = -1;    // cycle of the first sample of round 0 (sched round 0, cycle 0)
  int64_t afe_acquired_frame = -1;  // global frame released in slot 0 of round 0
  std::array<unsigned, kLanes> afe_slip{}, afe_missing{}, afe_lost{}, afe_overflow{}, afe_silent{};
  std::vector<int64_t> afe_event_cycles;  // cycles of the model's lane events, silent ones included
  std::array<unsigned, kLanes> afe_mark{};
  std::vector<int64_t> afe_mark_cycles;  // cycles of the model's events that mark the line in flight
  // Slots whose frame differs from the slot's own on some lane: per lane the global frame
  // delivered instead, or -1 for a zero frame
  std::map<int64_t, std::array<int64_t, kLanes>> afe_substitutions;
  int64_t afe_slot_frame = -1;  // global frame of the slot on the model's output

  // Called after every core edge
  std::function<void()> on_cycle;

  // Checks
  int failures = 0;
  void expect(bool condition, const char* format, ...);
  // A tagged check prints its tag, which dv/known_failures.txt can name
  void expect_tagged(const char* tag, bool condition, const char* format, ...);
  bool assertion_fired() const;

 private:
  void report_failure(const char* tag, const char* format, va_list args);
  void pre_posedge();
  void post_posedge();
  void lane_rise(int lane);
  void sample_pulsers();
  void drive_ready();
  void close_firing();
  void step_afe_model();

  int64_t lane_phase_[kLanes];
  int64_t next_core_edge_ = kCoreTicks / 2;
  bool next_core_rise_ = false;
  int64_t next_lane_rise_[kLanes];
  int64_t next_lane_fall_[kLanes];
  int64_t frame_global_[kLanes] = {};

  // Stream protocol state
  bool held_valid_ = false;
  uint64_t held_data_ = 0;
  unsigned held_user_ = 0;
  bool held_last_ = false;
  unsigned ready_low_left_ = 0;

  // Pulser state
  uint32_t pulse_p_[4] = {0, 0, 0, 0};
  uint32_t pulse_n_[4] = {0, 0, 0, 0};
  bool firing_open_ = false;

  // APB completion captured at the edge
  bool apb_done_ = false;
  uint32_t apb_rdata_ = 0;
  bool apb_slverr_ = false;
  bool apb_write_done_ = false;
  uint32_t apb_write_address_ = 0;
  uint32_t apb_write_data_ = 0;
  unsigned apb_write_strobe_ = 0;
};

}  // namespace tb
