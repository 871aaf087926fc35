// Checker self-test harness

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>

#include "../../checkers/jbf_checker_model.h"
#include "Vtb_checkers.h"
#include "verilated.h"

namespace {

constexpr uint64_t kWatchdogCycles = 400000;
constexpr int kResetCycles = 8;

std::string plusarg(VerilatedContext* context, const char* name, const char* fallback) {
  std::string key = std::string("+") + name + "=";
  const char* match = context->commandArgsPlusMatch(key.c_str() + 1);
  if (match == nullptr || match[0] == '\0') return fallback;
  return std::string(match).substr(key.size());
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  // Let every firing assertion report, since the faulty tests expect them
  context->errorLimit(1000000);
  std::string name = plusarg(context.get(), "name", "checkers");

  auto top = std::make_unique<Vtb_checkers>(context.get());
  top->clk = 0;
  top->rst_n = 0;
  top->eval();

  // Run until the bench reaches its verdict or the watchdog expires
  uint64_t cycle = 0;
  bool watchdog = false;
  while (cycle <= kResetCycles || !top->done) {
    if (cycle == kResetCycles) top->rst_n = 1;
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
    context->timeInc(1);
    cycle++;
    if (cycle >= kWatchdogCycles) {
      watchdog = true;
      break;
    }
  }
  top->final();

  // The checker's own count must match the errors it raised
  uint64_t raised = context->errorCount();
  std::printf("tb_checkers: %llu cycles, %llu errors raised, %d counted by the checkers\n",
              static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(raised),
              top->errors_reported);
  std::string reason;
  if (watchdog) {
    reason = "watchdog expired";
  } else if (!top->passed) {
    reason = "checker failures differ from the injected fault";
  } else if (raised != static_cast<uint64_t>(top->errors_reported)) {
    reason = "error count differs from the checker's failure count";
  }
  if (reason.empty()) {
    std::printf("PASS %s\n", name.c_str());
    return 0;
  }
  std::printf("FAIL %s: %s\n", name.c_str(), reason.c_str());
  return 1;
}

// Encoders that place the exact geometry on the pair stream
extern "C" {

void tb_geometry_encode(int handle, int lane, int channel, int beam, int sample, int* window_index, int* fraction,
                        int* phase, int* range) {
  const jbf_checker::Line* line = jbf_checker::line_get(handle);
  double delay = jbf_checker::exact_delay(*line, lane, channel, beam, sample);
  int bits = line->fraction_bits;
  double steps_per_fine = std::ldexp(1.0, bits - 9);
  int64_t position =
      static_cast<int64_t>(std::floor((delay + 4480.0 - 128.0 * (channel % 4)) * steps_per_fine + 0.5));
  int64_t whole = position >> bits;
  *window_index = static_cast<int>((line->fire_round + whole - 1) & 0xFFFF);
  *fraction = static_cast<int>(position & ((int64_t{1} << bits) - 1));
  double turns = line->nco_phase + line->nco_step * (delay - 512.0 * sample) / 128.0;
  *phase = static_cast<int>(static_cast<int64_t>(std::floor(turns + 0.5)) & 0xFFFF);
  jbf_checker::Point point = line->point(beam, sample);
  int element = line->channel_map[(16 * lane + channel) & 127];
  *range = static_cast<int>(std::hypot(std::floor(point.x + 0.5) - line->element_x[element],
                                       std::floor(point.z + 0.5) - line->element_z[element]));
}

void tb_geometry_point(int handle, int beam, int sample, int* point_x, int* point_z, int* center_x,
                       int* center_x_frac) {
  const jbf_checker::Line* line = jbf_checker::line_get(handle);
  jbf_checker::Point point = line->point(beam, sample);
  *point_x = static_cast<int>(std::floor(point.x + 0.5));
  *point_z = static_cast<int>(std::floor(point.z + 0.5));
  int first = line->element_x[0];
  int last = line->element_x[line->element_last];
  *center_x = std::clamp(*point_x, std::min(first, last), std::max(first, last));

  // Centre in 1/64 unit, clipped to the ends with their fractions
  int64_t first64 = 64 * int64_t(first) + line->element_x_frac[0];
  int64_t last64 = 64 * int64_t(last) + line->element_x_frac[line->element_last];
  int64_t center64 = std::clamp(static_cast<int64_t>(std::floor(64.0 * point.x + 0.5)), std::min(first64, last64),
                                std::max(first64, last64));
  *center_x_frac = static_cast<int>(center64 - 64 * int64_t(*center_x));
}
}
