// Unit bench build size

#pragma once

// Full build, overridden with -D for the reduced builds
#ifndef JBF_LANES
#define JBF_LANES 8
#define JBF_CHANNELS 16
#define JBF_BEAMS 4
#endif

namespace unit_bench {

constexpr int kLanes = JBF_LANES;
constexpr int kChannels = JBF_CHANNELS;
constexpr int kBeams = JBF_BEAMS;

}  // namespace unit_bench
