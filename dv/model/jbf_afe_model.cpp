// Receive front reference model

#include "jbf_afe_model.h"

#include <algorithm>

namespace afe {

namespace {

// Index difference modulo 256, read as a signed number
int index_difference(uint8_t a, uint8_t b) { return int(int8_t(uint8_t(a - b))); }

bool inside(int value, int low, int high) { return value >= low && value <= high; }

}  // namespace

Model::Model(const Inputs &in) : in_(in) {
  clear_core();
  for (int i = 0; i < kLanes; i++) {
    clear_write_side(i);
    clear_core_side(i);
  }
}

// The core side keeps the FIFO up, whatever the write side does, until a reset clears it
bool Model::fifo_up(int i, int64_t cycle) const {
  const Fifo &f = fifos_[i];
  return f.read_out && f.up_edge >= 0 && cycle >= f.up_edge;
}

int Model::visible_count(int i, int64_t cycle) const {
  if (!fifo_up(i, cycle)) return 0;
  int count = 0;
  for (const Entry &entry : fifos_[i].entries) {
    if (entry.visible > cycle) break;
    count++;
  }
  return count;
}

void Model::pop(int i, bool released) {
  fifos_[i].entries.pop_front();
  fifos_[i].read_count++;
  if (released) {
    stats.released[i]++;
  } else {
    stats.dropped[i]++;
  }
}

// Write side: its pointer, its copy of the read pointer and its release count
void Model::clear_write_side(int i) {
  Fifo &f = fifos_[i];
  f.frame_edges_since_pins = 0;
  f.write_out = false;
  f.frame_edges_since_release = 0;
  f.write_count = 0;
  f.read_seen[0] = f.read_seen[1] = 0;
}

// Core side: its pointer, its copy of the write pointer and its view of the write side. A
// release already scheduled by pins that rose again after a front-end reset is kept.
void Model::clear_core_side(int i) {
  Fifo &f = fifos_[i];
  f.read_out = false;
  if (!f.started) f.read_release_edge = -1;
  if (!f.write_out) f.up_edge = -1;
  f.read_count = 0;
  f.entries.clear();
  lanes_[i].presented = false;
}

void Model::clear_core() {
  phase_ = Phase::Reset;
  lane_set_ = 0;
  reacquire_q_ = false;
  idle_q_ = false;
  restart_q_ = false;
  wait_first_ = 0;
  target_valid_ = false;
  target_ = 0;
  target_written_q_ = false;
  first_lane_ = 0;
  first_decision_ = 0;
  expected_ = 0;
  lane_up_ = 0;
  frame_zero_.fill(true);
  frame_seq_.fill(0);
  for (LaneState &lane : lanes_) {
    bool presented = lane.presented;
    lane = LaneState{};
    lane.presented = presented;
  }
  stages_.clear();
  element_q_.fill(0);
  overflow_due_.clear();
  overflow_last_due_.fill(-1);
  out_lanes_.fill(Lane{});
  out_events_ = Events{};
  out_sched_ = Sched{};
  out_lane_up_ = 0;
}

void Model::apply_resets() {
  // Core domain: asserted at once, released on the second core edge
  if (!in_.rst_n) {
    clear_core();
    core_pin_high_ = false;
    core_release_edge_ = -1;
  } else if (!core_pin_high_) {
    core_pin_high_ = true;
    core_release_edge_ = edge_ + 2;
  }

  // Each FIFO is in reset while either pin is low, and starts once the core reset is released.
  // The core reset clears both sides at once. A front-end reset clears the write side at once,
  // and reaches the core side through a synchronizer: the core side keeps its state until the
  // second core edge after the pin falls, and is cleared from that edge. This is the two-state
  // case, in which the core side's copies of the write pointer and refused count change on that
  // same edge, so the reset raises no lane event of its own.
  for (int i = 0; i < kLanes; i++) {
    Fifo &f = fifos_[i];
    bool afe_high = in_.afe_rst_n[i];
    if (afe_high && !f.afe_pin_high) f.afe_rise_edge = edge_;
    if (!in_.rst_n) {
      clear_write_side(i);
      f.pins_high = false;
      f.started = false;
      f.clear_edges.clear();
      clear_core_side(i);
    } else if (!afe_high) {
      if (f.afe_pin_high) {
        clear_write_side(i);
        f.clear_edges.push_back(edge_ + 2);
      }
      f.pins_high = false;
      f.started = false;
    } else if (!f.pins_high) {
      f.pins_high = true;
      if (core_pin_high_ && edge_ >= core_release_edge_) start_fifo(i);
    }
    f.afe_pin_high = afe_high;
  }
}

// Both resets count as high from now: the write side counts its frame edges, and the core side
// leaves reset on the second core edge after the core reset or the fourth after the front-end
// pin rose, whichever is later
void Model::start_fifo(int i) {
  Fifo &f = fifos_[i];
  f.started = true;
  f.read_release_edge = std::max(edge_ + 2, f.afe_rise_edge + 4);
  f.frame_edges_since_pins = 0;
}

// What the core side does on a core edge, for the cycle that the edge starts
void Model::fifo_core_edge() {
  for (int i = 0; i < kLanes; i++) {
    Fifo &f = fifos_[i];
    while (!f.clear_edges.empty() && f.clear_edges.front() <= edge_) {
      f.clear_edges.pop_front();
      clear_core_side(i);
    }
    if (f.read_release_edge >= 0 && edge_ >= f.read_release_edge) {
      f.read_out = true;
      f.read_release_edge = -1;
    }
  }
}

void Model::frame_edge(int i) {
  Fifo &f = fifos_[i];
  bool valid = in_.frame_valid[i];
  if (!f.pins_high || !f.started) {
    if (valid) stats.discarded[i]++;
    return;
  }

  // Release the write side on the second edge. The core side's release crosses over only
  // once the write side is out of reset, so frames are taken from the third edge after both.
  bool write_released = false;
  if (!f.write_out && ++f.frame_edges_since_pins >= 2) {
    write_released = true;
    f.write_out = true;
    f.up_edge = edge_ + 2;
  }
  // The core side has left reset only once a front-end reset has reached it
  bool read_out = f.read_out && f.clear_edges.empty();
  if (read_out && f.write_out && !write_released) f.frame_edges_since_release++;
  bool accept = f.frame_edges_since_release >= 3;

  // Judge fullness by the read position of two edges ago
  int64_t seen = f.read_seen[1];
  f.read_seen[1] = f.read_seen[0];
  f.read_seen[0] = f.read_count;
  if (!valid) return;
  if (!accept) {
    stats.discarded[i]++;
    return;
  }
  int64_t outstanding = f.write_count - seen;
  stats.write_fill[i] = std::max(stats.write_fill[i], int(outstanding));
  if (outstanding >= kFifoFrames) {
    stats.refused_run[i]++;
    stats.refused_run_max[i] = std::max(stats.refused_run_max[i], stats.refused_run[i]);
    stats.refused[i]++;
    stats.overflow[i]++;
    // Refused frames that reach the core side together leave one cycle apart
    int64_t due = std::max(edge_ + kOverflowDelay, overflow_last_due_[i] + 1);
    overflow_last_due_[i] = due;
    overflow_due_.push_back({due, uint8_t(1u << i)});
    return;
  }
  stats.refused_run[i] = 0;
  f.entries.push_back({in_.frame_index[i], in_.frame_seq[i], edge_ + 2});
  f.write_count++;
  stats.written[i]++;
}

void Model::start_wait(uint8_t lanes) {
  phase_ = Phase::Wait;
  lane_set_ = lanes;
  wait_first_ = edge_;
  target_valid_ = false;
  target_written_q_ = false;
  first_lane_ = 0;
  lane_up_ = 0;
  frame_zero_.fill(true);
  for (int i = 0; i < kLanes; i++) {
    LaneState &lane = lanes_[i];
    lane.role = ((lanes >> i) & 1) ? Role::Acquire : Role::Off;
    lane.presented = false;
    lane.settled = false;
    lane.slip_pending = false;
    lane.run = 0;
  }
}

void Model::timeout(Stage &stage) {
  bool any = false;
  for (int i = 0; i < kLanes; i++) any = any || (lanes_[i].role == Role::Acquire && lanes_[i].presented);
  if (!any) {
    start_wait(in_.lane_enable);
    return;
  }
  for (int i = 0; i < kLanes; i++) {
    if (lanes_[i].role != Role::Acquire || lanes_[i].presented) continue;
    lanes_[i].role = Role::Lost;
    stage.events.silent |= uint8_t(1u << i);
    stats.silent[i]++;
  }
}

void Model::drop_between(int64_t cycle) {
  for (int i = 0; i < kLanes; i++) {
    LaneState &lane = lanes_[i];
    if (!fifo_up(i, cycle)) lane.run = 0;
    int count = visible_count(i, cycle);
    if (count == 0) continue;
    int d = index_difference(fifos_[i].entries.front().index, expected_);
    if (lane.role == Role::Up && inside(d, -kWindow, -1)) {
      pop(i, false);
      lane.slip_pending = true;
    } else if (lane.role == Role::Lost && (d < 0 || d > kWindow)) {
      pop(i, false);
      lane.run = 0;
    } else if (lane.role == Role::Off) {
      pop(i, false);
    }
  }
}

void Model::decide(int64_t cycle, Stage &stage) {
  stats.decisions++;
  uint8_t up = 0;
  for (int i = 0; i < kLanes; i++) {
    LaneState &lane = lanes_[i];
    uint8_t bit = uint8_t(1u << i);
    bool live = fifo_up(i, cycle);
    int count = visible_count(i, cycle);
    int d = count > 0 ? index_difference(fifos_[i].entries.front().index, expected_) : 0;
    bool zero = true;

    // Rejoin a lost lane after a run of expected heads, with no line in flight
    bool counted = false;
    if (lane.role == Role::Lost && live && count > 0 && d == 0) {
      if (lane.run == kRejoinRun && idle_q_) {
        lane.role = Role::Up;
        lane.slip_pending = false;
        lane.run = 0;
      } else {
        pop(i, false);
        lane.run = std::min(lane.run + 1, kRejoinRun);
        counted = true;
      }
    } else if (lane.role == Role::Lost) {
      lane.run = 0;
    }

    if (lane.role == Role::Up) {
      enum { kNone, kSlip, kMissing, kLost } event = kNone;
      if (!live) {
        event = kLost;
      } else if (count == 0) {
        event = kMissing;
      } else if (d == 0) {
        zero = false;
        frame_seq_[i] = fifos_[i].entries.front().seq;
        pop(i, true);
      } else if (inside(d, -kWindow, -1)) {
        pop(i, false);
        event = kSlip;
      } else if (inside(d, 1, kWindow)) {
        event = kMissing;
      } else {
        pop(i, false);
        event = kLost;
      }
      if (lane.slip_pending && event != kLost) event = kSlip;
      lane.slip_pending = false;
      if (event == kSlip) {
        stage.events.slip |= bit;
        stats.slip[i]++;
      } else if (event == kMissing) {
        stage.events.missing |= bit;
        stats.missing[i]++;
      } else if (event == kLost) {
        stage.events.lost |= bit;
        stats.lost[i]++;
        lane.role = Role::Lost;
        lane.run = 0;
      }
    } else if (lane.role == Role::Lost) {
      if (!counted && count > 0 && (d < 0 || d > kWindow)) pop(i, false);
    } else if (count > 0) {
      pop(i, false);
    }
    frame_zero_[i] = zero;
    if (lane.role == Role::Up) up |= bit;
  }
  lane_up_ = up;
  expected_ = uint8_t(expected_ + 1);
  if (up == 0) restart_q_ = true;
}

void Model::core_edge() {
  edge_++;
  core_cycle();
  fifo_core_edge();
}

// Evaluate the cycle that the core edge ends, and register its outputs
void Model::core_cycle() {
  if (!core_pin_high_ || edge_ < core_release_edge_) return;
  if (edge_ == core_release_edge_) {
    // Cycle 0 after the reset: the first acquisition starts and the FIFOs leave reset
    clear_core();
    phase_ = Phase::Start;
    for (int i = 0; i < kLanes; i++)
      if (fifos_[i].pins_high && !fifos_[i].started) start_fifo(i);
    return;
  }

  // Evaluate the cycle that this edge ends
  int64_t n = edge_ - 1;
  Stage stage;
  bool restart = reacquire_q_ || restart_q_;
  restart_q_ = false;

  // Register every lane's head against the target
  std::array<bool, kLanes> head_valid{};
  std::array<uint8_t, kLanes> head{};
  std::array<int, kLanes> count{};
  for (int i = 0; i < kLanes; i++) {
    count[i] = visible_count(i, n);
    head_valid[i] = count[i] > 0;
    head[i] = head_valid[i] ? fifos_[i].entries.front().index : 0;
  }

  bool target_write = false;
  uint8_t target_next = target_;
  switch (phase_) {
    case Phase::Reset:
      break;

    case Phase::Start:
      start_wait(in_.lane_enable);
      break;

    case Phase::Wait:
    case Phase::Search: {
      // Every lane is down in the cycle after a REACQUIRE, so nothing is dropped in it
      if (reacquire_q_) break;

      // Keep the newest frame while waiting, chase the target while searching
      bool searching = phase_ == Phase::Search;
      bool all_equal = true;
      bool any_lane = false;
      for (int i = 0; i < kLanes; i++) {
        LaneState &lane = lanes_[i];
        if (lane.role == Role::Acquire) {
          any_lane = true;
          all_equal = all_equal && lane.equal_q;
          if (count[i] >= 1) lane.presented = true;
          if (!searching && count[i] <= 1) lane.settled = true;
          if (!searching && count[i] > 1) pop(i, false);
          if (searching && head_valid[i] && target_valid_ && index_difference(head[i], target_) < 0) pop(i, false);
        } else if (count[i] > 0) {
          // Disabled and left-out lanes keep nothing before the match
          pop(i, false);
        }
      }

      // Match once every lane's registered head equals a target that has settled
      if (searching && target_valid_ && !target_written_q_ && any_lane && all_equal) {
        expected_ = target_;
        phase_ = Phase::Slack;
        first_decision_ = n + kStartCycles;
        for (LaneState &lane : lanes_)
          if (lane.role == Role::Acquire) lane.role = Role::Up;
        break;
      }

      // Leave out the lanes that disagree with the target when enough others agree
      bool search_timeout = searching && (n - search_first_ + 1) % kSearchTimeoutCycles == 0;
      if (search_timeout) {
        int taking_part = 0;
        int agreeing = 0;
        for (const LaneState &lane : lanes_) {
          if (lane.role != Role::Acquire) continue;
          taking_part++;
          agreeing += target_valid_ && lane.head_valid_q && lane.head_q == target_;
        }
        if (agreeing >= 1 && 2 * agreeing >= taking_part) {
          for (int i = 0; i < kLanes; i++) {
            LaneState &lane = lanes_[i];
            if (lane.role != Role::Acquire || (lane.head_valid_q && lane.head_q == target_)) continue;
            lane.role = Role::Lost;
            stage.events.silent |= uint8_t(1u << i);
            stats.silent[i]++;
          }
        } else {
          first_lane_ = (first_lane_ + 1) % kLanes;
        }

        // Clear the target and wait again, so that the cadence starts from fresh frames
        phase_ = Phase::Wait;
        target_valid_ = false;
        for (LaneState &lane : lanes_) lane.settled = false;
      }

      // Take a new target from the first lane ahead, counting up from lane F
      if (searching && !search_timeout && !target_written_q_) {
        for (int step = 0; step < kLanes; step++) {
          int i = (first_lane_ + step) % kLanes;
          if (lanes_[i].role == Role::Acquire && lanes_[i].ahead_q) {
            target_next = lanes_[i].head_q;
            target_write = true;
            break;
          }
        }
      }

      // Leave out the lanes that stay silent
      if ((n - wait_first_ + 1) % kTimeoutCycles == 0) {
        timeout(stage);
        if (phase_ == Phase::Wait && wait_first_ == edge_) break;
      }
      if (!searching) {
        bool done = true;
        for (const LaneState &lane : lanes_)
          if (lane.role == Role::Acquire) done = done && lane.presented && lane.settled;
        if (done) {
          phase_ = Phase::Search;
          search_first_ = n + 1;
        }
      }
      break;
    }

    case Phase::Slack:
      if (!reacquire_q_) drop_between(n);
      if (n + 1 == first_decision_) phase_ = Phase::Run;
      break;

    case Phase::Run: {
      int64_t since = n - first_decision_;
      stage.run = true;
      stage.cycle = int(since % kRoundCycles);
      stage.round = int((since / kRoundCycles) & 0xFFFF);
      if (since == 0) {
        stage.events.acquired = true;
        stats.acquired++;
      }
      if (reacquire_q_) {
        // The command takes every lane down at once, so a release now carries zero frames
        lane_up_ = 0;
        if (since % kSlotCycles == 0) frame_zero_.fill(true);
      } else if (since % kSlotCycles == 0) {
        decide(n, stage);
      } else {
        drop_between(n);
      }
      break;
    }
  }
  stage.zero = frame_zero_;
  stage.seq = frame_seq_;
  stage.lane_up = lane_up_;

  // Registered heads and comparisons for the next cycle
  for (int i = 0; i < kLanes; i++) {
    LaneState &lane = lanes_[i];
    lane.head_valid_q = head_valid[i];
    lane.head_q = head[i];
    lane.ahead_q = head_valid[i] && (!target_valid_ || inside(index_difference(head[i], target_), 1, kWindow));
    lane.equal_q = head_valid[i] && target_valid_ && head[i] == target_;
  }
  if (phase_ == Phase::Search || phase_ == Phase::Wait) {
    if (target_write) {
      target_ = target_next;
      target_valid_ = true;
    }
    target_written_q_ = target_write;
  }

  // A new acquisition begins in the next cycle
  if (restart) start_wait(in_.lane_enable);
  reacquire_q_ = in_.reacquire;
  idle_q_ = in_.idle;

  // Three output registers, with the map and dead mask read on the way
  stages_.push_front(stage);
  while (stages_.size() > size_t(kOutputDelay)) stages_.pop_back();
  Stage idle_stage;
  const Stage &out = stages_.size() >= 3 ? stages_[2] : idle_stage;
  const Stage &next = stages_.size() >= 2 ? stages_[1] : idle_stage;
  for (int i = 0; i < kLanes; i++) {
    Lane &lane = out_lanes_[i];
    int channel = out.cycle % kChannels;
    bool dead = in_.dead_mask[element_q_[i]];
    lane.out_valid = out.run;
    lane.out_channel = out.run ? channel : 0;
    lane.out_dead = out.run && dead;
    lane.out_zeroed = out.run && (out.zero[i] || dead);
    lane.out_sample = (out.run && !lane.out_zeroed) ? frame_sample(i, out.seq[i], channel) : 0;
    lane.out_seq = out.seq[i];
    element_q_[i] = in_.channel_map[i * kMapLaneStride + next.cycle % kChannels] & (kElements - 1);
  }
  out_events_ = out.events;
  out_events_.overflow = 0;
  for (const auto &due : overflow_due_) {
    if (due.first == edge_) out_events_.overflow |= due.second;
  }
  overflow_due_.erase(std::remove_if(overflow_due_.begin(), overflow_due_.end(),
                                     [this](const std::pair<int64_t, uint8_t> &due) {
                                       return due.first <= edge_;
                                     }),
                      overflow_due_.end());

  // Mark the line for every release event, and for a refused frame only while the lane was up
  uint8_t overflow_up = uint8_t(out_events_.overflow & out_lane_up_);
  out_events_.mark = uint8_t(out_events_.slip | out_events_.missing | out_events_.lost | overflow_up);
  for (int i = 0; i < kLanes; i++)
    if ((out_events_.overflow & ~overflow_up) >> i & 1) stats.overflow_down[i]++;
  out_sched_.run = out.run;
  out_sched_.cycle = out.run ? out.cycle : 0;
  out_sched_.round = out.run ? out.round : 0;
  out_lane_up_ = out.lane_up;
}

}  // namespace afe
