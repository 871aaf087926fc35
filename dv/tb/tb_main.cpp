// Top-level testbench entry

#include <cstdio>
#include <cstring>
#include <map>

#include "tb_tests.h"

namespace tb {

std::string Args::text(const std::string& name, const std::string& fallback) const {
  const char* match = context_->commandArgsPlusMatch((name + "=").c_str());
  if (!match || !*match) return fallback;
  return std::string(match + 1 + name.size() + 1);
}

long Args::number(const std::string& name, long fallback) const {
  std::string value = text(name, "");
  return value.empty() ? fallback : std::strtol(value.c_str(), nullptr, 0);
}

std::map<std::string, TestFunction>& test_table() {
  static std::map<std::string, TestFunction> table;
  return table;
}

}  // namespace tb

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  tb::Args args(context.get());
  std::string name = args.text("test", "regs_reset");
  std::string label = args.text("name", name);
  uint64_t seed = uint64_t(args.number("seed", 1));

  auto& tests = tb::test_table();
  tests.emplace("regs_reset", tb::test_regs_reset);
  tests.emplace("regs_access", tb::test_regs_access);
  tests.emplace("regs_fields", tb::test_regs_fields);
  tests.emplace("model_selftest", tb::test_model_selftest);
  tests.emplace("reset_core", tb::test_reset_core);
  tests.emplace("reset_lane", tb::test_reset_lane);
  tests.emplace("calibrate", tb::test_calibrate);
  tests.emplace("bmode", tb::test_bmode);
  auto found = tests.find(name);
  if (found == tests.end()) {
    std::printf("FAIL %s: unknown test\n", label.c_str());
    return 1;
  }

  std::printf("%s: seed %llu\n", label.c_str(), static_cast<unsigned long long>(seed));
  std::fflush(stdout);
  tb::Env env(context.get(), seed);
  env.watchdog_cycles = uint64_t(args.number("watchdog", 3000000));
  std::string reason;
  try {
    found->second(env, args);
  } catch (const std::exception& error) {
    reason = error.what();
  }

  // Protocol monitors run under every test
  if (reason.empty() && !env.stream_errors.empty()) reason = "stream: " + env.stream_errors.front();
  if (reason.empty() && !env.parser.errors.empty()) reason = "packet: " + env.parser.errors.front();
  if (reason.empty() && !env.pulse_errors.empty()) reason = "pulser: " + env.pulse_errors.front();
  if (reason.empty() && env.assertion_fired()) reason = "assertion failed in the design";
  if (reason.empty() && env.failures) reason = std::to_string(env.failures) + " checks failed";
  std::printf("%s: %llu cycles, %llu APB transfers, %zu packets\n", label.c_str(),
              static_cast<unsigned long long>(env.cycle_count), static_cast<unsigned long long>(env.apb_transfers),
              env.parser.packets.size());
  if (reason.empty()) {
    std::printf("PASS %s\n", label.c_str());
    return 0;
  }
  std::printf("FAIL %s: %s\n", label.c_str(), reason.c_str());
  return 1;
}
