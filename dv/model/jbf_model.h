// Transaction-level reference model of the receive and transmit paths

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "jbf_config.h"
#include "jbf_geometry.h"
#include "jbf_packet.h"

namespace jbf {

// RF frames as released to the block, by global frame number and slot
class FrameSource {
 public:
  virtual ~FrameSource() = default;
  virtual const std::array<int16_t, 128>& frame(int64_t global) = 0;
};


// Stages of the error budget, each switchable to its bit-exact arithmetic
enum Stage : unsigned {
  kStageDemod = 1u << 0,        // demodulator arithmetic up to the ring rounding
  kStageRingRound = 1u << 1,    // rounding and clamp of the ring sample
  kStageGeometry = 1u << 2,     // integer geometry of delay and phase, unquantized
  kStageFraction = 1u << 3,     // delay fraction and 16-bit phase
  kStageKernel = 1u << 4,       // interpolation coefficients from the table and its steps
  kStageRotation = 1u << 5,     // 12-bit angle and sine table
  kStageWeight = 1u << 6,       // weights and the reciprocal of the renormalization
  kStageSampleRound = 1u << 7,  // interpolated sample rounded to 14 fraction bits and clamped
  kStageAccumulate = 1u << 8,   // weighted rotation, pair term and renormalization rounding
  kStagePost = 1u << 9,         // post filter rounding
  kStageOutput = 1u << 10,      // output gain rounding and clamp
  kStageAll = (1u << 11) - 1,
  // Diagnostics: the integer delay error split into its mean over the aperture and the rest
  kStageSharedDelay = 1u << 11,
  kStageElementDelay = 1u << 12,
  // Diagnostics: the window position or the phase alone as the Geometry section forms it
  kStagePosition = 1u << 13,
  kStagePhase = 1u << 14,
};

struct LineResult {
  std::vector<int16_t> i;  // bit-exact 16-bit format, beam-interleaved as in the packet
  std::vector<int16_t> q;
  std::vector<int32_t> wide_i;  // bit-exact wide format, kWideUnits per output LSB
  std::vector<int32_t> wide_q;
  std::vector<double> unrounded_i;  // bit-exact before the output rounding and clamp, output LSB
  std::vector<double> unrounded_q;
  std::vector<double> ideal_i;  // double precision with exact geometry, same scale
  std::vector<double> ideal_q;
  std::vector<double> reference_i;  // double precision with the delays of the Geometry section unquantized
  std::vector<double> reference_q;
  std::vector<std::vector<double>> mixed_i;  // one per budget mask, output LSB, output rounding in the line's format
  std::vector<std::vector<double>> mixed_q;
  bool wide = false;  // POST.WIDE of the configuration the line was fired with
  bool out_of_window = false;  // the trailer's flag: a weighted pair missed and its event came by the closing token
  bool out_of_window_unsettled = false;  // that event came within a few cycles of the token
  uint64_t lost_pairs = 0;               // weighted pairs out of window, each an OOW_COUNT event
  // Cycle of each lost pair's event on the ring output, and of the closing token on the post output, both from
  // cycle 0 of the fire round
  std::vector<int64_t> out_of_window_events;
  int64_t close_cycle = 0;
  bool lag_range = false;  // the line's delay spread does not fit the echo ring
  bool saturated = false;       // a 16-bit sample was clamped
  bool wide_saturated = false;  // a wide sample was clamped
  bool uncertain = false;  // a weighted tap sits where the ring timing is not specified
  unsigned read_lag = 0;
  int64_t fire_round = 0;
  int64_t t0 = 0;

  // Sample k and the saturation flag in a format, as a packet of that format carries them
  int32_t sample_i(size_t k, bool in_wide) const { return in_wide ? wide_i[k] : int32_t(i[k]); }
  int32_t sample_q(size_t k, bool in_wide) const { return in_wide ? wide_q[k] : int32_t(q[k]); }
  bool saturated_in(bool in_wide) const { return in_wide ? wide_saturated : saturated; }
  // Sample k in the line's own format, output LSB
  double word_i(size_t k) const { return wide ? wide_i[k] / kWideUnits : double(i[k]); }
  double word_q(size_t k) const { return wide ? wide_q[k] / kWideUnits : double(q[k]); }
};

struct TxPlan {
  std::array<int64_t, 128> delay{};  // core cycles after the earliest element, -1 if silent
  int64_t fire_to_edge = 0;          // core cycles from the fire to the earliest edge
  int64_t t0 = 0;                    // fine units from the fire to the receive time zero
};

TxPlan transmit_plan(const Config& config, const Line& line);

class Demodulator;

// Receive path from the released frames to the packet samples
class ReceiveModel {
 public:
  explicit ReceiveModel(FrameSource& frames);
  ~ReceiveModel();
  void acquired(int64_t acquired_frame);
  // frame0 is the global frame released in slot 0 of the line's fire round
  LineResult line(const Config& config, const Line& line, int64_t frame0);
  int64_t acquired_frame() const { return acquired_frame_; }
  // Values the demodulator clamped in the frames it has run since the acquisition
  uint64_t demod_clamps() const;
  std::vector<unsigned> budget_masks;  // stage masks to compute alongside, empty for none

 private:
  FrameSource& frames_;
  Demodulator* demod_;
  int64_t acquired_frame_ = 0;
};
unsigned samples_per_beam(const Config& config, const Line& line);
int model_selftest();

}  // namespace jbf
