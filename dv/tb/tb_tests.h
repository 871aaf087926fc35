// Top-level tests

#pragma once

#include <map>
#include <string>

#include "tb_env.h"

namespace tb {

class Args {
 public:
  explicit Args(VerilatedContext* context) : context_(context) {}
  std::string text(const std::string& name, const std::string& fallback) const;
  long number(const std::string& name, long fallback) const;

 private:
  VerilatedContext* context_;
};

using TestFunction = void (*)(Env&, const Args&);

// Test table, filled by a Registration object in each test file
std::map<std::string, TestFunction>& test_table();

struct Registration {
  Registration(const char* name, TestFunction function) { test_table()[name] = function; }
};

void test_regs_reset(Env& env, const Args& args);
void test_regs_access(Env& env, const Args& args);
void test_regs_fields(Env& env, const Args& args);
void test_model_selftest(Env& env, const Args& args);
void test_reset_core(Env& env, const Args& args);
void test_reset_lane(Env& env, const Args& args);
void test_calibrate(Env& env, const Args& args);
void test_bmode(Env& env, const Args& args);

}  // namespace tb
