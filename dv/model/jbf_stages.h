// Model stages, one per specification section

#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <memory>
#include <vector>

#include "jbf_model.h"

namespace jbf {

// Widths of the delay fraction and of the pair phase
constexpr int kFractionBits = 14;
constexpr int kFractionSteps = 1 << kFractionBits;
constexpr int kPhaseBits = 16;

// Interpolation kernel table: points, coefficient fraction bits, and the widths of entries and steps
constexpr int kKernelPointBits = 9;
constexpr int kKernelPoints = 1 << kKernelPointBits;
constexpr int kKernelFractionBits = 16;
constexpr int kKernelEntryBits = 18;
constexpr int kKernelStepBits = 9;

struct PostOutput {
  std::vector<int16_t> exact;
  std::vector<int32_t> wide;  // wide format, 2^-16 output LSB
  std::vector<double> unrounded;  // bit-exact up to the gain product, before its rounding and clamp, output LSB
  std::vector<double> ideal;      // output LSB, no rounding or saturation
  bool saturated = false;
  bool wide_saturated = false;
};

const std::vector<int>& hb1_coefficients();
const std::vector<int>& hb2_coefficients();
void nco(unsigned step, int64_t frame, int* cosine, int* negative_sine);

// Demodulator state of all 128 lane-channel slots since the last acquisition
class Demodulator {
 public:
  struct Sample {
    std::complex<int> exact;
    std::complex<double> unrounded;  // exact arithmetic before the ring rounding
    std::complex<double> ideal;
  };

  void reset(int64_t acquired_frame);
  void run_to_round(const Config& config, FrameSource& frames, int64_t round);
  const Sample* sample(int slot, int64_t round) const;
  void forget_before(int64_t round);
  int64_t rounds_done() const { return next_frame_ / 4; }
  int64_t acquired_frame() const { return acquired_frame_; }
  // Values that a saturating stage clamped (gain trim, mixer, HB1, ring word) since the reset
  uint64_t clamps() const { return clamps_; }

 private:
  struct Channel {
    int64_t mean = 0;
    double ideal_mean = 0.0;
    std::array<std::complex<int64_t>, 11> v{};
    std::array<std::complex<double>, 11> ideal_v{};
    std::array<std::complex<int64_t>, 31> u{};
    std::array<std::complex<double>, 31> ideal_u{};
  };
  int64_t acquired_frame_ = 0;
  int64_t next_frame_ = 0;
  int64_t first_round_ = 0;
  uint64_t clamps_ = 0;
  std::array<Channel, 128> channels_{};
  std::array<std::deque<Sample>, 128> baseband_{};
};

// Newton-Raphson reciprocal of jbf_recip, y with mantissa_bits - 1 fraction bits
struct Reciprocal {
  int64_t y;
  int shift;
};
Reciprocal reciprocal(uint64_t x, int mantissa_bits = 16);

struct ApodTerms {
  int shift = 0;
  int64_t rho = 16384;
  int64_t kappa = 0;
};

struct ApodResult {
  bool in_aperture = false;
  bool dead = false;
  uint16_t weight = 0;
  double ideal_weight = 0.0;      // exact window at the exact position, same aperture decision
  double reference_weight = 0.0;  // exact window at the position formed from the integer geometry
};

ApodTerms apod_terms(const Config& config);
ApodResult apodize(const Config& config, const ApodTerms& terms, int element, unsigned n, int64_t range,
                   int64_t point_x, int64_t point_z, int64_t center_x64, double ideal_center_x);

std::array<double, 4> interp_kernel(double mu);
std::array<double, 4> interp_kernel_fast(double mu);
// Table entries H[f] for f = 0 to kKernelPoints, the last one the kernel at mu = 1
const std::array<std::array<int, 4>, kKernelPoints + 1>& interp_table();
// Coefficients c_t of every fraction, interpolated between the table entries
const std::array<std::array<int, 4>, kFractionSteps>& interp_coefficients();
void rotation(unsigned phase, int* cosine, int* sine);
std::complex<int64_t> pair_term(const std::array<std::complex<int>, 4>& taps, unsigned fraction, unsigned phase,
                                unsigned weight);
struct RenormalizeGain {
  int64_t g;
  int e;
};
RenormalizeGain renormalize_gain(int64_t all, int64_t live);
std::complex<int64_t> renormalize(std::complex<int64_t> sum, int64_t all, int64_t live);



// Reciprocal square root table of kappa, G[j] for m = 64 + j
constexpr int kKappaTableSize = 192;
const std::array<int64_t, kKappaTableSize>& kappa_table();

// Rounding of point and element (delta, Q14) projected on the direction from the element to the point, and the
// fraction of the floor root from its remainder, both in 1/256 fine unit
struct RootCorrection {
  int64_t kappa = 0;
  int64_t fraction = 0;
};
RootCorrection root_correction(int64_t delta_x, int64_t delta_z, int64_t dx, int64_t dz, int64_t remainder);

// Geometry of one line, stepped through its output samples in order
struct PairGeometry {
  int64_t window_index = 0;  // absolute round of tap 0, not wrapped
  unsigned fraction = 0;
  unsigned phase = 0;
  int64_t range = 0;
  int64_t kappa = 0;  // rounding correction, 1/256 fine unit
  int64_t root_fraction = 0;  // F, 1/256 fine unit
  unsigned tap_before_start = 0;
  double ideal_position = 0.0;      // exact geometry: window position in rounds, absolute, tap 1 at floor
  double ideal_phase = 0.0;         // exact geometry: rotation in cycles
  double reference_position = 0.0;  // delay as the Geometry section forms it, before quantization
  double reference_phase = 0.0;
};

struct BeamPoint {
  int64_t x = 0;
  int64_t z = 0;
  int64_t center_x = 0;
  int64_t center_z = 0;
  int64_t center_x64 = 0;  // aperture centre in 1/64 fine unit, as jbf_apod takes it
  int64_t error_x = 0;  // point rounding error (P - 2^17 Pi) >> 3, Q14
  int64_t error_z = 0;
  double ideal_x = 0.0;
  double ideal_z = 0.0;
  double ideal_center_x = 0.0;
};

class LineGeometry {
 public:
  LineGeometry(const Config& config, const Line& line, int64_t t0, int64_t fire_round);
  unsigned read_lag() const { return read_lag_; }
  // The line's delay spread does not fit the echo ring (lag-range report)
  bool unfit() const { return unfit_; }
  int64_t excess_upper() const { return excess_upper_; }
  int64_t excess_lower() const { return excess_lower_; }
  // D_0 of beam b, the projection of O_b - O on the firing direction, Q17
  int64_t transmit_projection(unsigned b) const;
  // Advance to output sample n (0, 1, 2 and so on) and fill every beam and pair
  void step(unsigned n);
  const BeamPoint& beam(unsigned b) const { return beams_[b]; }
  const PairGeometry& pair(unsigned b, int slot) const { return pairs_[b][slot]; }

 private:
  struct State;
  const Config& config_;
  Line line_;
  int64_t t0_;
  int64_t fire_round_;
  unsigned read_lag_ = 0;
  bool unfit_ = false;
  int64_t excess_upper_ = 0;
  int64_t excess_lower_ = 0;
  std::array<BeamPoint, 4> beams_{};
  std::array<std::array<PairGeometry, 128>, 4> pairs_{};
  std::shared_ptr<State> state_;
};

// Samples a line delivers per beam for a depth, so that every kept output has its filter input, and back
size_t run_length(unsigned depth, unsigned decim_log2);
size_t kept_outputs(size_t run, unsigned decim_log2);

// Post filter and gain on a beam in sum units (256 per output LSB at unit gain), rounding only where asked, the
// output in the 16-bit or the wide format and given in output LSB either way
std::vector<double> post_mixed(const std::vector<double>& x, unsigned decim_log2, unsigned gain, bool round_filter,
                               bool round_output, bool wide = false);

PostOutput post_component(const std::vector<int64_t>& x, const std::vector<double>& ideal, unsigned decim_log2,
                          unsigned gain, const std::vector<int>& hb2);

}  // namespace jbf
