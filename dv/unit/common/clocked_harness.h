// Clocked unit harness

#pragma once

#include <cstdio>
#include <memory>
#include <string>

namespace unit_bench {

// Clock, reset and failure record of a harness that checks the outputs after every clock. The
// derived harness drives its idle inputs in clear_inputs() and compares in check_outputs().
template <typename Top>
class ClockedHarness {
 public:
  virtual ~ClockedHarness() { top_->final(); }

  std::string reason() const { return reason_; }

 protected:
  explicit ClockedHarness(long watchdog_cycles) : top_(new Top), watchdog_cycles_(watchdog_cycles) {}

  virtual void clear_inputs() = 0;
  virtual void check_outputs() = 0;

  // Hold reset over four clocks with idle inputs
  void reset() {
    top_->clk = 0;
    top_->rst_n = 0;
    clear_inputs();
    for (int i = 0; i < 4; i++) tick();
    top_->rst_n = 1;
    tick();
  }

  void idle_cycles(int count) {
    for (int i = 0; i < count; i++) {
      clear_inputs();
      step();
    }
  }

  // One clock with output checking
  void step() {
    tick();
    check_outputs();
  }

  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    cycle_++;
    if (cycle_ > watchdog_cycles_) fail("watchdog expired");
  }

  // Keep the first reason and count every failure
  void fail(const std::string& why) {
    if (failures_ == 0) reason_ = why;
    failures_++;
  }

  // Fail a check made outside the clock loop
  bool fail_now(const std::string& why) {
    reason_ = why;
    return false;
  }

  std::unique_ptr<Top> top_;
  long cycle_ = 0;
  int failures_ = 0;
  std::string reason_;

 private:
  long watchdog_cycles_;
};

// Print the verdict of a run and return its exit code
inline int report_verdict(const std::string& name, bool ok, const std::string& reason) {
  if (ok) {
    std::printf("PASS %s\n", name.c_str());
    return 0;
  }
  std::printf("FAIL %s: %s\n", name.c_str(), reason.c_str());
  return 1;
}

}  // namespace unit_bench
