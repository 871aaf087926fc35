// Top-level tests

#pragma once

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

void test_regs_reset(Env& env, const Args& args);
void test_regs_access(Env& env, const Args& args);
void test_model_selftest(Env& env, const Args& args);
void test_reset_core(Env& env, const Args& args);
void test_reset_lane(Env& env, const Args& args);
void test_calibrate(Env& env, const Args& args);
void test_bmode(Env& env, const Args& args);

}  // namespace tb
