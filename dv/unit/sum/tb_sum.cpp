// Beamforming sum unit test

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vjbf_sum.h"
#include "verilated.h"

#include "../common/build_size.h"
#include "../common/clocked_harness.h"
#include "../common/unit_bench.h"

namespace {

using unit_bench::floor_shift;
using unit_bench::get_bits;
using unit_bench::kBeams;
using unit_bench::kChannels;
using unit_bench::kLanes;
using unit_bench::put_bits;
using unit_bench::Recip;
using unit_bench::reference_recip;

constexpr int kElements = kLanes * kChannels;
constexpr int kTreeLevels = kLanes > 4 ? 3 : kLanes > 2 ? 2 : kLanes > 1 ? 1 : 0;
constexpr int kLatency = 26 + kTreeLevels;
constexpr long kWatchdogCycles = 2000000;
constexpr double kSnrTarget = 70.0;
constexpr int kFractionW = 14;
constexpr int kFractionSteps = 1 << kFractionW;
constexpr int kWindowPairW = 226 + kFractionW;
constexpr int kPairKindLsb = 147 + 77 + kFractionW;
constexpr int kKernelPoints = 512;
constexpr int kPointShift = kFractionW - 9;

enum PairKind { kPairIdle = 0, kPairData = 1, kPairAbort = 2 };
enum BeamKind { kBeamIdle = 0, kBeamData = 1, kBeamAbort = 2 };

int64_t sign_extend(uint64_t value, int width) {
  uint64_t sign = 1ull << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

// One window pair as driven on a lane
struct WindowPair {
  int kind = kPairIdle;
  int beam = 0;
  int channel = 0;
  int sample = 0;
  int first = 0;
  int last = 0;
  int fraction = 0;
  int phase = 0;
  int in_aperture = 0;
  int dead = 0;
  int weight = 0;
  int out_of_window = 0;
  int tap_i[4] = {};
  int tap_q[4] = {};
  // Unquantized values for the double-precision model
  double exact_mu = 0.0;
  double exact_phase = 0.0;
  double exact_weight = 0.0;
};

void pack_window_pair(uint32_t* words, int lsb, const WindowPair& pair) {
  for (int tap = 0; tap < 4; tap++) {
    put_bits(words, lsb + tap * 32, 16, static_cast<uint16_t>(pair.tap_q[tap]));
    put_bits(words, lsb + tap * 32 + 16, 16, static_cast<uint16_t>(pair.tap_i[tap]));
  }
  put_bits(words, lsb + 128, 1, pair.out_of_window);
  int wpair = lsb + 129;
  put_bits(words, wpair + 0, 16, pair.weight);
  put_bits(words, wpair + 16, 1, pair.dead);
  put_bits(words, wpair + 17, 1, pair.in_aperture);
  int base = wpair + 18;
  put_bits(words, base + 0, 21, 0);
  put_bits(words, base + 21, 16, pair.phase);
  put_bits(words, base + 37, kFractionW, pair.fraction);
  int upper = base + 37 + kFractionW;
  put_bits(words, upper + 0, 4, 0);
  put_bits(words, upper + 4, 16, 0);
  put_bits(words, upper + 20, 1, pair.last);
  put_bits(words, upper + 21, 1, pair.first);
  put_bits(words, upper + 22, 12, pair.sample);
  put_bits(words, upper + 34, 4, pair.channel);
  put_bits(words, upper + 38, 2, pair.beam);
  put_bits(words, upper + 40, 2, pair.kind);
}

struct BeamSample {
  int kind = kBeamIdle;
  int beam = 0;
  int first = 0;
  int last = 0;
  int64_t i = 0;
  int64_t q = 0;
  std::complex<double> exact;
  std::complex<double> quantized[3];
};

// Reference model written from the Beamforming section

// Least-squares kernel for +-0.35 of the sample rate
void design_kernel(double mu, double kernel[4]) {
  const double width = 0.7;
  auto sinc = [](double x) { return x == 0.0 ? 1.0 : std::sin(M_PI * x) / (M_PI * x); };
  double gram[4][5];
  for (int row = 0; row < 4; row++) {
    for (int col = 0; col < 4; col++) gram[row][col] = width * sinc(width * (row - col));
    gram[row][4] = width * sinc(width * (row - 1 - mu));
  }
  for (int pivot = 0; pivot < 4; pivot++) {
    int best = pivot;
    for (int row = pivot + 1; row < 4; row++) {
      if (std::fabs(gram[row][pivot]) > std::fabs(gram[best][pivot])) best = row;
    }
    for (int col = 0; col < 5; col++) std::swap(gram[pivot][col], gram[best][col]);
    for (int row = 0; row < 4; row++) {
      if (row == pivot) continue;
      double factor = gram[row][pivot] / gram[pivot][pivot];
      for (int col = pivot; col < 5; col++) gram[row][col] -= factor * gram[pivot][col];
    }
  }
  for (int row = 0; row < 4; row++) kernel[row] = gram[row][4] / gram[row][row];
}

struct Tables {
  int point[kKernelPoints + 1][4];
  int coef[kFractionSteps][4];
  int cosine[512];
  int sine[512];
  int step[16];
  Tables() {
    // Kernel at the table points in 16 fraction bits, ending on tap 2 alone at mu = 1
    for (int f = 0; f < kKernelPoints; f++) {
      double kernel[4];
      design_kernel(static_cast<double>(f) / kKernelPoints, kernel);
      for (int tap = 0; tap < 4; tap++) point[f][tap] = static_cast<int>(std::lround(kernel[tap] * 65536.0));
    }
    for (int tap = 0; tap < 4; tap++) point[kKernelPoints][tap] = tap == 2 ? 65536 : 0;

    // Coefficients interpolated between the points with the low fraction bits
    for (int fraction = 0; fraction < kFractionSteps; fraction++) {
      int f = fraction >> kPointShift;
      int64_t low = fraction & ((1 << kPointShift) - 1);
      for (int tap = 0; tap < 4; tap++) {
        int64_t step_value = point[f + 1][tap] - point[f][tap];
        coef[fraction][tap] =
            static_cast<int>(point[f][tap] + floor_shift(step_value * low + (1 << (kPointShift - 1)), kPointShift));
      }
    }
    for (int index = 0; index < 512; index++) {
      double angle = 2.0 * M_PI * (index + 0.5) / 4096.0;
      cosine[index] = static_cast<int>(std::lround(32767.0 * std::cos(angle)));
      sine[index] = static_cast<int>(std::lround(32767.0 * std::sin(angle)));
    }
    for (int residual = 0; residual < 16; residual++) {
      step[residual] = static_cast<int>(std::lround(33554432.0 * 2.0 * M_PI * (residual - 8) / 65536.0));
    }
  }
};

const Tables& tables() {
  static const Tables instance;
  return instance;
}

struct LaneTerm {
  int64_t i = 0;
  int64_t q = 0;
  int64_t all = 0;
  int64_t live = 0;
  std::complex<double> exact;
  double exact_all = 0.0;
  double exact_live = 0.0;
  // Double precision with the delay, then also the phase, taken as quantized
  std::complex<double> quantized[3];
};

long g_clamps[2] = {};

int64_t saturate(int64_t value, int width) {
  int64_t high = (1ll << (width - 1)) - 1;
  int64_t low = -(1ll << (width - 1));
  if (value > high || value < low) g_clamps[0]++;
  return std::min(std::max(value, low), high);
}

LaneTerm reference_pair(const WindowPair& pair) {
  LaneTerm term;
  if (pair.kind != kPairData) return term;
  bool live = pair.in_aperture && !pair.dead && !pair.out_of_window;
  int64_t weight = live ? pair.weight : 0;
  term.all = pair.in_aperture ? pair.weight : 0;
  term.live = weight;

  // Rotation by the table, corrected by the residual angle
  int coarse = pair.phase >> 4;
  int residual = pair.phase & 15;
  int octant = coarse >> 9;
  int index = coarse & 511;
  if (octant & 1) index = 511 - index;
  int64_t near = tables().cosine[index];
  int64_t far = tables().sine[index];
  if (((octant >> 0) ^ (octant >> 1)) & 1) std::swap(near, far);
  int64_t step = ((octant >> 1) & 1) ? -tables().step[residual] : tables().step[residual];
  int64_t near_fixed = floor_shift(256 * near - floor_shift(far * step, 17) + 128, 8);
  int64_t far_fixed = floor_shift(256 * far + floor_shift(near * step, 17) + 128, 8);
  int64_t cosine = (((octant >> 2) ^ (octant >> 1)) & 1) ? -near_fixed : near_fixed;
  int64_t sine = ((octant >> 2) & 1) ? -far_fixed : far_fixed;
  int64_t weight_cos = floor_shift(weight * cosine + (1 << 14), 15);
  int64_t weight_sin = floor_shift(weight * sine + (1 << 14), 15);

  // Interpolation, rounded half up to 14 fraction bits
  int64_t sum_i = 0;
  int64_t sum_q = 0;
  for (int tap = 0; tap < 4; tap++) {
    sum_i += static_cast<int64_t>(pair.tap_i[tap]) * tables().coef[pair.fraction][tap];
    sum_q += static_cast<int64_t>(pair.tap_q[tap]) * tables().coef[pair.fraction][tap];
  }
  int64_t value_i = saturate(floor_shift(sum_i + 2, 2), 30);
  int64_t value_q = saturate(floor_shift(sum_q + 2, 2), 30);
  int64_t rotated_i = value_i * weight_cos - value_q * weight_sin;
  int64_t rotated_q = value_i * weight_sin + value_q * weight_cos;
  term.i = floor_shift(rotated_i + (1 << 20), 21);
  term.q = floor_shift(rotated_q + (1 << 20), 21);

  // Double-precision model of the same algorithm
  if (pair.in_aperture) term.exact_all = pair.exact_weight;
  if (live) {
    double kernel[4];
    design_kernel(pair.exact_mu, kernel);
    std::complex<double> value;
    for (int tap = 0; tap < 4; tap++) value += kernel[tap] * std::complex<double>(pair.tap_i[tap], pair.tap_q[tap]);
    term.exact = pair.exact_weight * std::polar(1.0, 2.0 * M_PI * pair.exact_phase) * value * 256.0;
    term.exact_live = pair.exact_weight;
    design_kernel(static_cast<double>(pair.fraction) / kFractionSteps, kernel);
    value = 0.0;
    for (int tap = 0; tap < 4; tap++) value += kernel[tap] * std::complex<double>(pair.tap_i[tap], pair.tap_q[tap]);
    term.quantized[0] = pair.exact_weight * std::polar(1.0, 2.0 * M_PI * pair.exact_phase) * value * 256.0;
    term.quantized[1] = pair.exact_weight * std::polar(1.0, 2.0 * M_PI * pair.phase / 65536.0) * value * 256.0;
    term.quantized[2] = pair.weight / 32768.0 * std::polar(1.0, 2.0 * M_PI * pair.phase / 65536.0) * value * 256.0;
  }
  return term;
}

void reference_renorm(const LaneTerm& total, BeamSample& out) {
  if (total.live == 0) {
    out.i = 0;
    out.q = 0;
  } else if (total.all == total.live) {
    out.i = total.i;
    out.q = total.q;
  } else {
    Recip recip = reference_recip(static_cast<uint32_t>(total.live));
    int all_shift = 63 - __builtin_clzll(static_cast<uint64_t>(total.all));
    uint64_t all_mantissa = ((static_cast<uint64_t>(total.all) << 15) >> all_shift) & 0xFFFF;
    uint64_t gain = ((all_mantissa * recip.mantissa) >> 15) & 0xFFFF;
    int shift = all_shift > recip.shift ? all_shift - recip.shift : 0;
    shift = std::min(shift, 22);
    for (int part = 0; part < 2; part++) {
      int64_t value = part == 0 ? total.i : total.q;
      __int128 full = static_cast<__int128>(value) * static_cast<__int128>(gain);
      __int128 scaled = full * 128;
      int down = 22 - shift;
      __int128 result = scaled >= 0 ? (scaled >> down) : -((-scaled + ((static_cast<__int128>(1) << down) - 1)) >> down);
      if (result > INT32_MAX || result < INT32_MIN) g_clamps[1]++;
      if (result > INT32_MAX) result = INT32_MAX;
      if (result < INT32_MIN) result = INT32_MIN;
      (part == 0 ? out.i : out.q) = static_cast<int64_t>(result);
    }
  }
  double scale = total.exact_live > 0.0 ? total.exact_all / total.exact_live : 0.0;
  out.exact = total.exact * scale;
  for (int k = 0; k < 2; k++) out.quantized[k] = total.quantized[k] * scale;
  out.quantized[2] = total.live > 0 ? total.quantized[2] * (static_cast<double>(total.all) / total.live) : 0.0;
}

// Harness
struct Options {
  std::string test = "random";
  uint64_t seed = 1;
  bool dead = true;
};

struct Scene {
  bool speckle = false;
  std::vector<double> x;
  std::vector<double> z;
  std::vector<double> amplitude;
};

class Harness : public unit_bench::ClockedHarness<Vjbf_sum> {
 public:
  explicit Harness(const Options& options)
      : ClockedHarness(kWatchdogCycles), options_(options), rng_(options.seed) {}

  bool run() {
    reset();
    if (options_.test == "point" || options_.test == "speckle") {
      run_scene(options_.test == "speckle");
    } else if (options_.test == "sweep") {
      run_sweep();
    } else {
      for (int block = 0; block < 24 && failures_ == 0; block++) {
        run_random(block);
        std::printf("[%8ld] block %d done, %ld samples checked\n", cycle_, block, checked_);
      }
    }
    idle_cycles(kLatency + 4);
    if (!expected_.empty() && failures_ == 0) fail("expected outputs never appeared");
    std::printf("[%8ld] checked %ld beam samples and %ld abort tokens bit-exactly\n", cycle_,
                checked_, aborts_checked_);
    if (failures_ != 0) return false;
    if (checked_ == 0) return fail_now("no sample checked");
    if (options_.test == "abort" && aborts_checked_ == 0) return fail_now("no abort checked");
    std::printf("coverage: %ld renormalized, %ld interpolation clamps, %ld output clamps\n",
                renormalized_, g_clamps[0], g_clamps[1]);
    if (options_.test == "renorm" && renormalized_ == 0) return fail_now("no renormalized sample");
    if (options_.test == "extreme" && g_clamps[0] == 0) return fail_now("interpolation never saturated");
    if (options_.test == "sweep") {
      long fractions = std::count(fraction_seen_.begin(), fraction_seen_.end(), true);
      std::printf("coverage: %ld of %d fractions swept\n", fractions, kFractionSteps);
      if (fractions != kFractionSteps) return fail_now("sweep missed a fraction");
    }
    if (options_.test == "point" || options_.test == "speckle") {
      double snr = 10.0 * std::log10(signal_power_ / std::max(error_power_, 1e-30));
      std::printf("SNR against the double-precision model: %.1f dB over %ld samples "
                  "(%ld renormalized), target %.0f dB\n",
                  snr, checked_, renormalized_, kSnrTarget);
      const char* const kQuantized[3] = {"delay", "delay and phase", "delay, phase and weight"};
      for (int k = 0; k < 3; k++) {
        double part = 10.0 * std::log10(quantized_signal_[k] / std::max(quantized_error_[k], 1e-30));
        std::printf("SNR with the %s quantized, for information: %.1f dB\n", kQuantized[k], part);
      }
      if (snr < kSnrTarget) return fail_now("SNR " + std::to_string(snr) + " dB below target");
    }
    return true;
  }

 private:
  void clear_inputs() override {
    for (int lane = 0; lane < kLanes; lane++) {
      put_bits(&top_->echo_sum_pair_q[0], lane * kWindowPairW + kPairKindLsb, 2, kPairIdle);
    }
  }

  void check_outputs() override {
    const uint32_t* words = &top_->sum_post_sample_q[0];
    BeamSample got;
    got.q = sign_extend(get_bits(words, 0, 32), 32);
    got.i = sign_extend(get_bits(words, 32, 32), 32);
    got.last = get_bits(words, 64, 1);
    got.first = get_bits(words, 65, 1);
    got.beam = get_bits(words, 66, 2);
    got.kind = get_bits(words, 68, 2);
    auto found = expected_.find(cycle_);
    if (found == expected_.end()) {
      if (got.kind != kBeamIdle) fail("unexpected output token at cycle " + std::to_string(cycle_));
      return;
    }
    const BeamSample& want = found->second;
    bool ok = got.kind == want.kind;
    if (want.kind == kBeamData) {
      ok = ok && got.beam == want.beam && got.first == want.first && got.last == want.last &&
           got.i == want.i && got.q == want.q;
      checked_++;
      std::complex<double> error(got.i - want.exact.real(), got.q - want.exact.imag());
      signal_power_ += std::norm(want.exact);
      error_power_ += std::norm(error);
      for (int k = 0; k < 3; k++) {
        std::complex<double> part(got.i - want.quantized[k].real(), got.q - want.quantized[k].imag());
        quantized_signal_[k] += std::norm(want.quantized[k]);
        quantized_error_[k] += std::norm(part);
      }
    } else if (want.kind == kBeamAbort) {
      ok = ok && got.beam == 0 && got.first == 0 && got.last == 0 && got.i == 0 && got.q == 0;
      aborts_checked_++;
    }
    if (!ok) {
      char text[256];
      std::snprintf(text, sizeof text,
                    "cycle %ld: got kind %d beam %d first %d last %d i %lld q %lld, expected kind %d "
                    "beam %d first %d last %d i %lld q %lld",
                    cycle_, got.kind, got.beam, got.first, got.last, static_cast<long long>(got.i),
                    static_cast<long long>(got.q), want.kind, want.beam, want.first, want.last,
                    static_cast<long long>(want.i), static_cast<long long>(want.q));
      std::printf("mismatch: %s\n", text);
      fail(text);
    }
    expected_.erase(found);
  }

  // Drive one cycle of pairs, one per lane, and track the slot sums
  void drive(const std::vector<WindowPair>& pairs) {
    for (int lane = 0; lane < kLanes; lane++) {
      pack_window_pair(&top_->echo_sum_pair_q[0], lane * kWindowPairW, pairs[lane]);
    }
    const WindowPair& head = pairs[0];
    if (head.kind == kPairAbort) {
      slot_open_ = false;
      BeamSample token;
      token.kind = kBeamAbort;
      expected_[cycle_ + kLatency] = token;
    } else if (head.kind == kPairData) {
      if (head.channel == 0) {
        slot_ = LaneTerm();
        slot_open_ = true;
      }
      for (int lane = 0; lane < kLanes; lane++) {
        LaneTerm term = reference_pair(pairs[lane]);
        slot_.i += term.i;
        slot_.q += term.q;
        slot_.all += term.all;
        slot_.live += term.live;
        slot_.exact += term.exact;
        slot_.exact_all += term.exact_all;
        slot_.exact_live += term.exact_live;
        for (int k = 0; k < 3; k++) slot_.quantized[k] += term.quantized[k];
      }
      if (head.channel == kChannels - 1 && slot_open_) {
        BeamSample sample;
        sample.kind = kBeamData;
        sample.beam = head.beam;
        sample.first = head.first;
        sample.last = head.last;
        reference_renorm(slot_, sample);
        if (slot_.all != slot_.live && slot_.live != 0) renormalized_++;
        expected_[cycle_ + kLatency] = sample;
        slot_open_ = false;
      }
    }
    step();
  }

  // Every phase once, and every fraction four times, each pair live at full weight on random taps
  void run_sweep() {
    std::uniform_int_distribution<int> tap(-20000, 20000);
    const int phases = 65536;
    const int per_slot = kLanes * kChannels;
    for (int slot = 0; slot * per_slot < phases && failures_ == 0; slot++) {
      for (int channel = 0; channel < kChannels; channel++) {
        std::vector<WindowPair> pairs(kLanes);
        for (int lane = 0; lane < kLanes; lane++) {
          int phase = slot * per_slot + lane * kChannels + channel;
          WindowPair& pair = pairs[lane];
          pair.kind = kPairData;
          pair.beam = slot % kBeams;
          pair.channel = channel;
          pair.first = 1;
          pair.last = 1;
          pair.phase = phase;
          pair.fraction = (phase * 7) & (kFractionSteps - 1);
          fraction_seen_[pair.fraction] = true;
          pair.in_aperture = 1;
          pair.weight = 0x8000;
          for (int t = 0; t < 4; t++) {
            pair.tap_i[t] = tap(rng_);
            pair.tap_q[t] = tap(rng_);
          }
        }
        drive(pairs);
      }
      if (slot % 64 == 63) std::printf("[%8ld] %d phases swept\n", cycle_, (slot + 1) * per_slot);
    }
  }

  // Random pairs, flags, gaps and aborts
  void run_random(int block) {
    std::uniform_int_distribution<int> any(0, 65535);
    std::uniform_int_distribution<int> percent(0, 99);
    bool extreme = options_.test == "extreme" || block % 6 == 5;
    bool renorm = options_.test == "renorm" || block % 6 == 4;
    bool abort = options_.test == "abort" || block % 6 == 3;
    int beams = std::uniform_int_distribution<int>(1, kBeams)(rng_);
    int rounds = 30;
    for (int round = 0; round < rounds && failures_ == 0; round++) {
      for (int slot = 0; slot < 4; slot++) {
        int abort_at = (abort && percent(rng_) < 15) ? std::uniform_int_distribution<int>(0, kChannels - 1)(rng_) : -1;
        for (int channel = 0; channel < kChannels; channel++) {
          std::vector<WindowPair> pairs(kLanes);
          if (slot < beams) {
            for (int lane = 0; lane < kLanes; lane++) {
              WindowPair& pair = pairs[lane];
              pair.kind = kPairData;
              pair.beam = slot;
              pair.channel = channel;
              pair.sample = round;
              pair.first = round == 0;
              pair.last = round == rounds - 1;
              pair.fraction = any(rng_) & (kFractionSteps - 1);
              pair.phase = any(rng_);
              pair.in_aperture = percent(rng_) < 80;
              pair.dead = percent(rng_) < (renorm ? 30 : 5);
              pair.out_of_window = percent(rng_) < (renorm ? 20 : 3);
              pair.weight = pair.in_aperture ? std::uniform_int_distribution<int>(0, 0x8000)(rng_) : 0;
              if (extreme && percent(rng_) < 50) pair.weight = 0x8000;
              if (renorm && percent(rng_) < 10) pair.weight = std::uniform_int_distribution<int>(1, 4)(rng_);
              for (int tap = 0; tap < 4; tap++) {
                int limit = extreme ? 32767 : 8000;
                pair.tap_i[tap] = std::uniform_int_distribution<int>(-limit - 1, limit)(rng_);
                pair.tap_q[tap] = std::uniform_int_distribution<int>(-limit - 1, limit)(rng_);
                if (extreme && percent(rng_) < 30) {
                  pair.tap_i[tap] = (tap & 1) ? 32767 : -32768;
                  pair.tap_q[tap] = (tap & 1) ? -32768 : 32767;
                }
              }
            }
          }
          if (channel == abort_at) {
            for (int lane = 0; lane < kLanes; lane++) {
              pairs[lane] = WindowPair();
              pairs[lane].kind = kPairAbort;
              pairs[lane].beam = slot;
            }
          }
          drive(pairs);
          if (channel == abort_at) break;
        }
        if (abort_at >= 0) {
          idle_cycles(std::uniform_int_distribution<int>(0, 20)(rng_));
        }
      }
    }
  }

  // Point targets or speckle seen by a 128-element linear array
  void run_scene(bool speckle) {
    const double pitch = 936.0;         // fine units, 0.3 mm
    const double carrier = 5.0 / 37.5;  // cycles per RF sample
    const double sigma = 6.0;           // pulse envelope, RF samples
    const int beams = 4;
    const int rounds = 400;
    const int first_sample = 300;

    // Scatterers in fine units
    Scene scene;
    std::normal_distribution<double> gauss(0.0, 1.0);
    if (speckle) {
      for (int k = 0; k < 6000; k++) {
        scene.x.push_back(std::uniform_real_distribution<double>(-6000.0, 6000.0)(rng_));
        scene.z.push_back(256.0 * std::uniform_real_distribution<double>(first_sample - 10.0, first_sample + rounds + 10.0)(rng_));
        scene.amplitude.push_back(gauss(rng_));
      }
    } else {
      for (int k = 0; k < 6; k++) {
        scene.x.push_back(-1500.0 + 1000.0 * (k % 4));
        scene.z.push_back(256.0 * (first_sample + 20.0 + 25.0 * k) + 37.0 * k);
        scene.amplitude.push_back(1.0);
      }
    }

    // Baseband echoes per element, one sample per round
    std::vector<double> element_x(kElements);
    for (int e = 0; e < kElements; e++) element_x[e] = (e - 63.5) * pitch;
    int samples = first_sample + rounds + 80;
    std::vector<std::vector<std::complex<double>>> echo(kElements, std::vector<std::complex<double>>(samples));
    double peak = 0.0;
    for (int e = 0; e < kElements; e++) {
      for (size_t k = 0; k < scene.x.size(); k++) {
        double dx = scene.x[k] - element_x[e];
        double delay = (scene.z[k] + std::sqrt(dx * dx + scene.z[k] * scene.z[k])) / 128.0;
        std::complex<double> rotation = std::polar(1.0, -2.0 * M_PI * carrier * delay);
        int centre = static_cast<int>(delay / 4.0);
        for (int index = std::max(0, centre - 12); index < std::min(samples, centre + 13); index++) {
          double t = 4.0 * index - delay;
          echo[e][index] += scene.amplitude[k] * std::exp(-0.5 * t * t / (sigma * sigma)) * rotation;
        }
      }
      for (auto& value : echo[e]) peak = std::max(peak, std::max(std::fabs(value.real()), std::fabs(value.imag())));
    }
    double scale = 16000.0 / peak;
    std::vector<std::vector<int>> echo_i(kElements, std::vector<int>(samples));
    std::vector<std::vector<int>> echo_q(kElements, std::vector<int>(samples));
    for (int e = 0; e < kElements; e++) {
      for (int index = 0; index < samples; index++) {
        echo_i[e][index] = static_cast<int>(std::lround(echo[e][index].real() * scale));
        echo_q[e][index] = static_cast<int>(std::lround(echo[e][index].imag() * scale));
      }
    }

    // A few dead elements so that renormalization is exercised, unless the run asks for none
    std::vector<bool> dead(kElements, false);
    if (options_.dead) dead[60] = dead[75] = dead[90] = true;

    // Beam lines and pairs
    std::printf("[%8ld] %s scene with %zu scatterers ready\n", cycle_, speckle ? "speckle" : "point",
                scene.x.size());
    for (int round = 0; round < rounds && failures_ == 0; round++) {
      if (round % 100 == 0) std::printf("[%8ld] round %d, %ld samples checked\n", cycle_, round, checked_);
      int sample = first_sample + round;
      for (int slot = 0; slot < 4; slot++) {
        for (int channel = 0; channel < kChannels; channel++) {
          std::vector<WindowPair> pairs(kLanes);
          if (slot < beams) {
            double beam_x = -1500.0 + 1000.0 * slot;
            double point_z = 256.0 * sample;
            for (int lane = 0; lane < kLanes; lane++) {
              int e = lane * kChannels + channel;
              WindowPair& pair = pairs[lane];
              pair.kind = kPairData;
              pair.beam = slot;
              pair.channel = channel;
              pair.sample = sample & 0xFFF;
              pair.first = round == 0;
              pair.last = round == rounds - 1;
              double dx = beam_x - element_x[e];
              double delay = (point_z + std::sqrt(dx * dx + point_z * point_z)) / 128.0;
              double position = delay / 4.0;
              int whole = static_cast<int>(std::floor(position));
              double mu = position - whole;
              int fraction = static_cast<int>(std::lround(mu * kFractionSteps));
              int base = whole - 1;
              if (fraction == kFractionSteps) {
                fraction = 0;
                base++;
              }
              pair.fraction = fraction;
              pair.exact_mu = mu;
              double cycles = carrier * delay;
              pair.exact_phase = cycles - std::floor(cycles);
              pair.phase = static_cast<int>(std::lround(pair.exact_phase * 65536.0)) & 0xFFFF;
              for (int tap = 0; tap < 4; tap++) {
                int index = base + tap;
                bool inside = index >= 0 && index < samples;
                pair.tap_i[tap] = inside ? echo_i[e][index] : 0;
                pair.tap_q[tap] = inside ? echo_q[e][index] : 0;
              }
              if (base != whole - 1) pair.exact_mu = mu - 1.0;
              double nu = std::fabs(dx) * 2.0 * 2.0 / (2.0 * point_z);
              pair.in_aperture = nu <= 1.0;
              pair.exact_weight = pair.in_aperture ? 0.5 * (1.0 + std::cos(M_PI * nu)) : 0.0;
              pair.weight = static_cast<int>(std::lround(pair.exact_weight * 32768.0));
              pair.dead = dead[e];
            }
          }
          drive(pairs);
        }
      }
    }
  }

  Options options_;
  std::mt19937_64 rng_;
  long checked_ = 0;
  long aborts_checked_ = 0;
  long renormalized_ = 0;
  std::map<long, BeamSample> expected_;
  LaneTerm slot_;
  bool slot_open_ = false;
  std::vector<bool> fraction_seen_ = std::vector<bool>(kFractionSteps, false);
  double signal_power_ = 0.0;
  double error_power_ = 0.0;
  double quantized_signal_[3] = {};
  double quantized_error_[3] = {};
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  VerilatedContext* context = Verilated::threadContextp();
  unit_bench::TestArgs args = unit_bench::read_test_args(context, "sum", "random");
  Options options;
  options.test = args.test;
  options.seed = args.seed;
  options.dead = unit_bench::plusarg_int(context, "dead", 1) != 0;
  const std::string& name = args.name;
  std::printf("%s: seed %llu\n", name.c_str(), static_cast<unsigned long long>(options.seed));
  Harness harness(options);
  bool ok = harness.run();
  return unit_bench::report_verdict(name, ok, harness.reason());
}
