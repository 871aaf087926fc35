// Read-lag bound as Geometry states it

#pragma once

#include <cstdint>

#include "../../model/jbf_config.h"
#include "../../model/jbf_geometry.h"

namespace lag {

struct SpecBound {
  int64_t largest = 0;   // bound on the largest excess of a weighted pair, fine units
  int64_t smallest = 0;  // bound on the smallest excess, fine units
  unsigned read_lag = 0;
  bool fits = true;
};

SpecBound spec_bound(const jbf::Config& config, const jbf::Line& line, int64_t t0);

}  // namespace lag
