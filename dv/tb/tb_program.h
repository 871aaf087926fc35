// Register programming through the header

#pragma once

#include "../model/jbf_config.h"
#include "tb_env.h"

namespace tb {

uint32_t scan_word0(const jbf::ScanEntry& entry);
uint32_t scan_word1(const jbf::ScanEntry& entry);
uint32_t firing_word(const jbf::FiringEntry& entry);
void program_config(Env& env, const jbf::Config& config);
void swap_now(Env& env);
void wait_acquired(Env& env, uint64_t limit);

}  // namespace tb
