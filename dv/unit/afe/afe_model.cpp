// Receive front reference model

#include "afe_model.h"

namespace afe {

namespace {

// Signed distance a - b between two frame indices, modulo 256
int index_distance(uint8_t a, uint8_t b) { return int(int8_t(uint8_t(a - b))); }

}  // namespace

void Model::reset_core() {
  phase_ = Phase::Init;
  reacquire_q_ = idle_q_ = false;
  timer_ = 0;
  target_ = 0;
  target_valid_ = target_hold_ = false;
  start_count_ = 0;
  expected_ = 0;
  run_ = false;
  cycle_ = round_ = 0;
  decide_ = first_decide_ = false;
  channel_ = 0;
  sample_valid_ = false;
  acquired_q_ = false;
  event_q_ = out_events_ = Events{};
  lane_up_q_ = out_lane_up_ = 0;
  sched_d1_ = sched_d2_ = out_sched_ = Sched{};
  for (Lane &lane : lanes_) {
    // The held frame and the selected sample have no reset
    uint32_t seq = lane.frame_seq;
    lane = Lane{};
    lane.frame_seq = seq;
  }
}

void Model::apply_resets() {
  for (int i = 0; i < kLanes; i++) {
    Fifo &f = fifos_[i];
    bool both_up = in_.rst_n && in_.afe_rst_n[i];
    if (!both_up) {
      f.wr_meta = f.wr_ready = false;
      f.rd_meta = f.rd_ready = false;
    }
    if (!f.wr_ready) {
      f.wr_far_meta = f.wr_far_up = false;
      f.wr_ptr = f.wr_rd_meta = f.wr_rd_ptr = 0;
      f.overflow_toggle = false;
    }
    if (!f.rd_ready) {
      f.rd_far_meta = f.rd_up = false;
      f.rd_ptr = f.rd_wr_meta = f.rd_wr_ptr = 0;
      f.overflow_meta = f.overflow_sync = f.overflow_seen = f.overflow_pulse = false;
    }
  }
  if (!in_.rst_n) {
    reset_core();
  }
}

void Model::frame_edge(int i) {
  Fifo &f = fifos_[i];
  Fifo next = f;
  bool both_up = in_.rst_n && in_.afe_rst_n[i];

  // Write side: frames count only once both sides are out of reset
  if (f.wr_ready) {
    next.wr_far_meta = f.rd_ready;
    next.wr_far_up = f.wr_far_meta;
    next.wr_rd_meta = f.rd_ptr;
    next.wr_rd_ptr = f.wr_rd_meta;
    if (in_.frame_valid[i]) {
      int fill = (f.wr_ptr - f.wr_rd_ptr) & kPtrMask;
      if (f.wr_far_up && fill > stats.write_fill[i]) stats.write_fill[i] = fill;
      if (!f.wr_far_up) {
        stats.discarded[i]++;
      } else if (((f.wr_ptr - f.wr_rd_ptr) & kPtrMask) == kFifoFrames) {
        next.overflow_toggle = !f.overflow_toggle;
        stats.refused[i]++;
      } else {
        next.mem[f.wr_ptr & (kFifoFrames - 1)] = Frame{in_.frame_index[i], in_.frame_seq[i]};
        next.wr_ptr = (f.wr_ptr + 1) & kPtrMask;
        stats.written[i]++;
      }
    }
  } else if (in_.frame_valid[i]) {
    stats.discarded[i]++;
  }
  next.wr_meta = both_up;
  next.wr_ready = both_up && f.wr_meta;
  f = next;
  apply_resets();
}

void Model::core_edge() {
  if (!in_.rst_n) {
    apply_resets();
    return;
  }

  // Look at every lane before the edge
  std::array<bool, kLanes> valid{}, acq{}, presented{};
  bool any_acq = false, all_presented = true, any_presented = false, all_at_target = true;
  bool all_settled = true;
  bool any_up = false;
  int ahead_lane = -1;
  for (int i = 0; i < kLanes; i++) {
    const Lane &lane = lanes_[i];
    valid[i] = fifos_[i].valid();
    acq[i] = lane.state == LaneState::Acq;
    presented[i] = lane.seen || valid[i];
    if (acq[i]) {
      any_acq = true;
      all_presented = all_presented && presented[i];
      all_settled = all_settled && (lane.settled || fifos_[i].count() <= kAcqKeep);
      any_presented = any_presented || presented[i];
      all_at_target = all_at_target && lane.at_target;
      if (lane.ahead && ahead_lane < 0) {
        ahead_lane = i;
      }
    }
    any_up = any_up || lane.state == LaneState::Up;
  }

  bool timeout = (phase_ == Phase::Wait || phase_ == Phase::Search) && timer_ == kTimeoutCycles - 1;
  bool acq_start = phase_ == Phase::Init || reacquire_q_ || (phase_ == Phase::Run && !any_up) ||
                   (timeout && !any_presented);
  bool match = phase_ == Phase::Search && target_valid_ && !target_hold_ && any_acq && all_at_target;
  bool expected_valid = phase_ == Phase::Start || phase_ == Phase::Run;

  // Lanes
  std::array<Lane, kLanes> next = lanes_;
  std::array<bool, kLanes> pop{};
  uint8_t up_mask = 0;
  for (int i = 0; i < kLanes; i++) {
    const Lane &lane = lanes_[i];
    Lane &n = next[i];
    const Fifo &f = fifos_[i];
    const Frame &head = f.head();
    int d = index_distance(head.index, expected_);
    bool behind = d >= -kWindow && d <= -1;
    bool forward = d >= 0 && d <= kWindow;
    int t = index_distance(head.index, target_);
    bool silent_now = acq[i] && timeout && !presented[i];
    bool release = false, slip = false, missing = false, lost = false;

    if (acq_start) {
      n.state = (in_.lane_enable >> i) & 1 ? LaneState::Acq : LaneState::Off;
      n.slip_pending = false;
    } else {
      switch (lane.state) {
        case LaneState::Off:
          pop[i] = valid[i];
          break;
        case LaneState::Acq:
          if (silent_now) n.state = LaneState::Lost;
          if (phase_ == Phase::Wait) {
            pop[i] = valid[i] && f.count() > kAcqKeep;
          } else if (phase_ == Phase::Search) {
            pop[i] = valid[i] && target_valid_ && t < 0;
          } else if (expected_valid) {
            n.state = LaneState::Up;
          }
          break;
        case LaneState::Up:
          if (decide_) {
            n.slip_pending = false;
            if (!f.rd_up) {
              lost = true;
              n.state = LaneState::Lost;
            } else if (valid[i] && !behind && !forward) {
              lost = true;
              pop[i] = true;
              n.state = LaneState::Lost;
            } else if (valid[i] && d == 0) {
              release = true;
              pop[i] = true;
              slip = lane.slip_pending;
            } else if (valid[i] && behind) {
              slip = true;
              pop[i] = true;
            } else if (lane.slip_pending) {
              slip = true;
            } else {
              missing = true;
            }
          } else if (valid[i] && behind) {
            pop[i] = true;
            n.slip_pending = true;
          }
          break;
        case LaneState::Lost:
          if (decide_ && valid[i] && forward && idle_q_) {
            n.state = LaneState::Up;
            release = d == 0;
            pop[i] = d == 0;
            missing = d != 0;
          } else {
            pop[i] = valid[i] && !(expected_valid && forward);
          }
          break;
      }
    }

    if (acq_start || !f.rd_up) {
      n.settled = false;
    } else if (acq[i] && phase_ == Phase::Wait && f.count() <= kAcqKeep) {
      n.settled = true;
    }
    if (acq_start || !f.rd_up) {
      n.seen = false;
    } else if (acq[i] && valid[i]) {
      n.seen = true;
    }
    n.ahead = valid[i] && (!target_valid_ || t > 0);
    n.at_target = valid[i] && target_valid_ && t == 0;
    n.head = head.index;

    n.ev_slip = slip;
    n.ev_missing = missing;
    n.ev_lost = lost;
    n.ev_overflow = f.overflow_pulse && lane.state != LaneState::Off;
    n.ev_silent = silent_now;

    if (release) {
      n.frame_seq = head.seq;
      stats.released[i]++;
    } else if (pop[i]) {
      stats.dropped[i]++;
    }
    if (decide_) {
      n.frame_zero = !release;
    }
    stats.slip[i] += slip;
    stats.missing[i] += missing;
    stats.lost[i] += lost;
    stats.silent[i] += silent_now;
    stats.overflow[i] += n.ev_overflow;

    // Output pipeline: channel select and map lookup, then zeroing
    n.s1_valid = sample_valid_;
    n.s1_zero = lane.frame_zero;
    n.s1_channel = channel_;
    n.s1_element = in_.channel_map[i * kMapLaneStride + channel_] & 0x7F;
    n.s1_sample = frame_sample(i, lane.frame_seq, channel_);
    bool dead = in_.dead_mask[lane.s1_element];
    n.out_valid = lane.s1_valid;
    n.out_zeroed = lane.s1_valid && (lane.s1_zero || dead);
    n.out_dead = lane.s1_valid && !lane.s1_zero && dead;
    n.out_channel = lane.s1_valid ? lane.s1_channel : 0;
    n.out_sample = (lane.s1_valid && !lane.s1_zero && !dead) ? lane.s1_sample : 0;

    if (lane.state == LaneState::Up) {
      up_mask |= uint8_t(1u << i);
    }
  }
  if (decide_) {
    stats.decisions++;
  }

  // Core side of every FIFO
  for (int i = 0; i < kLanes; i++) {
    Fifo &f = fifos_[i];
    Fifo n = f;
    bool both_up = in_.rst_n && in_.afe_rst_n[i];
    if (f.rd_ready) {
      n.rd_far_meta = f.wr_ready;
      n.rd_up = f.rd_far_meta;
      n.rd_wr_meta = f.wr_ptr;
      n.rd_wr_ptr = f.rd_wr_meta;
      n.overflow_meta = f.overflow_toggle;
      n.overflow_sync = f.overflow_meta;
      n.overflow_seen = f.overflow_sync;
      n.overflow_pulse = f.overflow_sync != f.overflow_seen;
      if (pop[i] && f.valid()) {
        n.rd_ptr = (f.rd_ptr + 1) & kPtrMask;
      }
    }
    n.rd_meta = both_up;
    n.rd_ready = both_up && f.rd_meta;
    f = n;
  }

  // Acquisition and cadence
  Phase phase = phase_;
  int timer = timer_;
  uint8_t target = target_;
  bool target_valid = target_valid_, target_hold = target_hold_;
  int start_count = start_count_;
  if (acq_start) {
    phase = Phase::Wait;
    timer = 0;
    target_valid = false;
    target_hold = false;
  } else {
    switch (phase_) {
      case Phase::Wait:
        timer = (timer_ + 1) % kTimeoutCycles;
        if (any_acq && all_presented && all_settled) phase = Phase::Search;
        break;
      case Phase::Search:
        timer = (timer_ + 1) % kTimeoutCycles;
        if (match) {
          phase = Phase::Start;
          start_count = kStartCycles - 2;
          target_hold = false;
        } else if (!target_hold_ && ahead_lane >= 0) {
          target = lanes_[ahead_lane].head;
          target_valid = true;
          target_hold = true;
        } else {
          target_hold = false;
        }
        break;
      case Phase::Start:
        start_count = start_count_ - 1;
        if (start_count_ == 0) phase = Phase::Run;
        break;
      default:
        break;
    }
  }

  bool run = run_, decide = decide_, first_decide = first_decide_;
  int cycle = cycle_, round = round_;
  if (acq_start) {
    run = decide = first_decide = false;
    cycle = round = 0;
  } else if (phase_ == Phase::Start && start_count_ == 0) {
    run = decide = first_decide = true;
  } else if (run_) {
    bool wrap = cycle_ == kRoundCycles - 1;
    cycle = wrap ? 0 : cycle_ + 1;
    round = wrap ? (round_ + 1) & 0xFFFF : round_;
    decide = cycle_ % kSlotCycles == kSlotCycles - 1;
    first_decide = false;
  }

  uint8_t expected = expected_;
  if (match) {
    expected = target_;
  } else if (decide_) {
    expected = uint8_t(expected_ + 1);
  }

  // Output alignment pipelines
  Events events{};
  for (int i = 0; i < kLanes; i++) {
    events.slip |= uint8_t(lanes_[i].ev_slip << i);
    events.missing |= uint8_t(lanes_[i].ev_missing << i);
    events.lost |= uint8_t(lanes_[i].ev_lost << i);
    events.overflow |= uint8_t(lanes_[i].ev_overflow << i);
    events.silent |= uint8_t(lanes_[i].ev_silent << i);
  }
  events.acquired = acquired_q_;
  if (first_decide_) stats.acquired++;

  out_events_ = event_q_;
  event_q_ = events;
  acquired_q_ = first_decide_;
  out_lane_up_ = lane_up_q_;
  lane_up_q_ = up_mask;
  out_sched_ = sched_d2_;
  sched_d2_ = sched_d1_;
  sched_d1_ = Sched{run_, cycle_, round_};
  channel_ = run_ ? cycle_ % kSlotCycles : 0;
  sample_valid_ = run_;

  reacquire_q_ = in_.reacquire;
  idle_q_ = in_.idle;
  phase_ = phase;
  timer_ = timer;
  target_ = target;
  target_valid_ = target_valid;
  target_hold_ = target_hold;
  start_count_ = start_count;
  run_ = run;
  decide_ = decide;
  first_decide_ = first_decide;
  cycle_ = cycle;
  round_ = round;
  expected_ = expected;
  lanes_ = next;

  apply_resets();
}

}  // namespace afe
