// Sample path simulation

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

#include "Vtb_path.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 2;
constexpr int kColorFirst = 1;
constexpr int kColorSecond = 2;
// Half core periods per frame clock half period (frame clock is clk/2)
constexpr int kFrameHalf = 2;
constexpr uint64_t kCycles = 1200;
// The ring test runs past 256 rounds after the tracked write, so that the
// ring laps it, and moves the read lag every 40 cycles
constexpr uint64_t kRingCycles = 5000;
constexpr uint64_t kLagStep = 40;
constexpr unsigned kLagRange = 320;
constexpr uint64_t kRunWatchdog = 400;

struct Lane {
  int phase = 0;
  int frames = 0;
  int index_offset = 0;
  int stuck_index = -1;
  int first_frame = 0;
  int second_frame = 0;
  bool fast = false;
};

class Bench {
 public:
  Bench(VerilatedContext *context, const std::string &test, uint32_t seed)
      : top_(new Vtb_path(context)), test_(test), random_(seed) {
    for (int lane = 0; lane < kLanes; lane++) {
      lanes_[lane].phase = int(random_() % (2 * kFrameHalf));
      lanes_[lane].first_frame = 30 + int(random_() % 20);
      lanes_[lane].second_frame = lanes_[lane].first_frame + 2 + int(random_() % 6);
    }
    top_->track_index = 10 + random_() % 8;
    // Track a sample whose address already held one, so the ring has wrapped
    if (test_ == "ring_wrap") top_->track_index = 256 + random_() % 24;
    top_->track_channel = random_() % 2;
    top_->read_lag = 6;
    top_->lane_enable = 0x3;
    top_->reacquire = 0;
    top_->afe_frame_valid = 0;
    top_->afe_frame_index = 0;
    top_->frame_color = 0;
    top_->frame_fill = 0;
    // Drop the resets after the first evaluation so that they see an edge
    top_->rst_n = 1;
    top_->afe_rst_n = 0x3;
    top_->clk = 0;
    top_->afe_frame_clk = 0;
    top_->eval();
    top_->rst_n = 0;
    top_->afe_rst_n = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  // Advance one core cycle, with the frame clocks at their own phases
  void cycle() {
    for (int half = 0; half < 2; half++) {
      step_++;
      top_->clk = half == 0;
      for (int lane = 0; lane < kLanes; lane++) {
        Lane &state = lanes_[lane];
        int period = state.fast ? kFrameHalf : 2 * kFrameHalf;
        int position = int((step_ + state.phase) % period);
        bool level = position < period / 2;
        bool was = (top_->afe_frame_clk >> lane) & 1;
        if (level && !was) present(lane);
        set_bit(top_->afe_frame_clk, lane, level);
      }
      top_->eval();
    }
    cycles_++;
  }

  int run() {
    std::printf("test %s: track index %u channel %u, colored frames %d/%d and %d/%d\n",
                test_.c_str(), unsigned(top_->track_index), unsigned(top_->track_channel),
                lanes_[0].first_frame, lanes_[0].second_frame, lanes_[1].first_frame,
                lanes_[1].second_frame);
    for (int n = 0; n < 4; n++) cycle();
    top_->afe_rst_n = 0x3;
    for (int n = 0; n < 3; n++) cycle();
    top_->rst_n = 1;

    uint64_t run_seen = 0;
    uint64_t cycles = test_ == "ring_wrap" ? kRingCycles : kCycles;
    while (cycles_ < cycles) {
      disturb();
      cycle();
      if (top_->run && run_seen == 0) {
        run_seen = cycles_;
        std::printf("  cycle %llu: cadence running\n", (unsigned long long)cycles_);
      }
      if (run_seen == 0 && cycles_ > kRunWatchdog) {
        return fail("watchdog: the cadence never started");
      }
      if (cycles_ % 200 == 0) {
        std::printf("  cycle %llu: round %u, lanes up %x, lane events %u\n",
                    (unsigned long long)cycles_, unsigned(top_->round), unsigned(top_->lane_up),
                    unsigned(top_->events_seen));
      }
      if (Verilated::threadContextp()->gotError()) {
        return fail("assertion failed");
      }
    }

    unsigned shown = top_->shown_checks;
    unsigned reads = top_->read_checks;
    unsigned lands = top_->land_checks;
    unsigned colored = top_->colored_shown;
    std::printf("  index checks %u, read-back checks %u, landings %u, colored frames shown %u\n",
                shown, reads, lands, colored);
    if (shown == 0) return fail("no released frame was checked");
    if (lands == 0) return fail("the tracked write never reached its macro");
    if (reads == 0) return fail("no window read covered the tracked index");
    unsigned unheld = top_->unheld_checks;
    unsigned lapped = top_->lapped_checks;
    unsigned wrapped = top_->wrapped_checks;
    std::printf("  unheld reads %u, of them after a lap %u, held reads past the wrap %u\n", unheld,
                lapped, wrapped);
    // The ring test must read the tracked index unheld, lapped and past the wrap
    if (test_ == "ring_wrap" && (unheld == 0 || lapped == 0 || wrapped == 0)) {
      return fail("the tracked index was not read in every state");
    }
    // With nothing disturbed, all four colored frames must come out
    if (test_ == "steady" && colored != 2 * kLanes) return fail("a colored frame was lost");
    unsigned missing = top_->missing_seen;
    unsigned silent = top_->silent_seen;
    unsigned up = top_->lane_up;
    std::printf("  missing events %u, lanes left out %x, lanes up %x\n", missing, silent, up);
    // A lane rejoins after its front-end reset without MISSING events
    if (test_ == "afe_reset" && (missing != 0 || up != 0x3)) {
      return fail("lane 1 did not rejoin cleanly");
    }
    // The search timeout leaves out the lane that never agrees, and only it
    if ((test_ == "disagree" || test_ == "disagree_ahead") &&
        (silent != 0x2 || up != 0x1 || missing != 0)) {
      return fail("lane 1 was not left out alone");
    }
    std::printf("PASS path_%s\n", test_.c_str());
    return 0;
  }

 private:
  template <typename T>
  static void set_bit(T &port, int bit, bool value) {
    port = T(value ? (port | (T(1) << bit)) : (port & ~(T(1) << bit)));
  }

  template <typename T>
  static void put(T &port, int lsb, int width, uint32_t value) {
    uint64_t mask = ((uint64_t(1) << width) - 1) << lsb;
    port = T((uint64_t(port) & ~mask) | ((uint64_t(value) << lsb) & mask));
  }

  // Present the next frame of a lane on its clock edge
  void present(int lane) {
    Lane &state = lanes_[lane];
    int frame = state.frames++;
    int color = 0;
    if (frame == state.first_frame) color = kColorFirst;
    if (frame == state.second_frame) color = kColorSecond;
    int index = state.stuck_index >= 0 ? state.stuck_index : frame + state.index_offset;
    put(top_->afe_frame_index, 8 * lane, 8, uint32_t(index) & 0xff);
    put(top_->frame_color, 2 * lane, 2, uint32_t(color));
    put(top_->frame_fill, 14 * lane, 14, uint32_t(random_() & 0x3fff));
    set_bit(top_->afe_frame_valid, lane, true);
  }

  // Apply the scenario's disturbance at fixed cycles
  void disturb() {
    uint64_t now = cycles_;
    if (test_ == "slip") {
      if (now == 150) lanes_[1].index_offset -= 1;
      if (now == 260) lanes_[1].index_offset += 2;
    } else if (test_ == "overflow") {
      lanes_[1].fast = now >= 120 && now < 200;
    } else if (test_ == "afe_reset") {
      if (now == 130) top_->afe_rst_n = 0x1;
      if (now == 150) top_->afe_rst_n = 0x3;
    } else if (test_ == "core_reset") {
      if (now == 300) top_->rst_n = 0;
      if (now == 305) top_->rst_n = 1;
    } else if (test_ == "disagree") {
      // Lane 1 repeats one index behind lane 0's, so the two never agree
      lanes_[1].stuck_index = 0xf0;
    } else if (test_ == "disagree_ahead") {
      // Lane 1 counts 100 frames ahead of lane 0 throughout
      lanes_[1].index_offset = 100;
    } else if (test_ == "reacquire") {
      top_->reacquire = now == 140;
    } else if (test_ == "ring_wrap") {
      // Move the read lag and settle it before the edge, because it reaches
      // the pair stream without a register and the checkers sample it there
      if (now % kLagStep == 0) {
        uint32_t lag = random_() % kLagRange;
        // Aim every other window at the tracked index, wherever the writes are
        if ((now / kLagStep) % 2 == 0) {
          lag = uint32_t(top_->round) - uint32_t(top_->track_index) + random_() % 8 - 4;
        }
        top_->read_lag = uint16_t(lag);
        top_->eval();
      }
    } else if (test_ == "quick_restart") {
      // Restart the cadence as soon as it runs, so that its first pairs reach
      // the ring after the next cadence has started
      top_->reacquire = top_->run && !restarted_;
      if (top_->run) restarted_ = true;
    }
  }

  int fail(const char *reason) {
    std::printf("FAIL path_%s: %s at cycle %llu\n", test_.c_str(), reason,
                (unsigned long long)cycles_);
    return 1;
  }

  std::unique_ptr<Vtb_path> top_;
  std::string test_;
  std::mt19937 random_;
  Lane lanes_[kLanes];
  uint64_t step_ = 0;
  uint64_t cycles_ = 0;
  bool restarted_ = false;
};

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  std::string test = "steady";
  uint32_t seed = 1;
  if (const char *arg = context->commandArgsPlusMatch("test=")) {
    if (*arg) test = std::string(arg).substr(6);
  }
  if (const char *arg = context->commandArgsPlusMatch("seed=")) {
    if (*arg) seed = uint32_t(std::strtoul(arg + 6, nullptr, 10));
  }

  Bench bench(context.get(), test, seed);
  return bench.run();
}
