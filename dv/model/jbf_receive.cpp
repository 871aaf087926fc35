// Receive path model

#include <algorithm>
#include <cmath>
#include <stdexcept>

#include "jbf_fixed.h"
#include "jbf_stages.h"

namespace jbf {

unsigned samples_per_beam(const Config& config, const Line& line) { return line.scan.depth >> config.decim_log2; }

ReceiveModel::ReceiveModel(FrameSource& frames) : frames_(frames), demod_(new Demodulator) {}

ReceiveModel::~ReceiveModel() { delete demod_; }

uint64_t ReceiveModel::demod_clamps() const { return demod_->clamps(); }

void ReceiveModel::acquired(int64_t acquired_frame) {
  acquired_frame_ = acquired_frame;
  demod_->reset(acquired_frame);
}

namespace {

// Echo ring timing of the full build, in core cycles
constexpr int kChannelsPerLane = 16;
constexpr int64_t kRoundCycles = 64;
constexpr int64_t kSlotCycles = 16;
constexpr int64_t kPairLatency = 36;
constexpr int64_t kEchoLatency = 5;
constexpr int64_t kSumLatency = 29;
constexpr int64_t kPostLatency = 21;
// Leave the line of an event this close to a closing token undecided, because the token can wait in the token
// queue of jbf_out
constexpr int64_t kCloseMargin = 3;
// Input that carries the first output at each decimation
constexpr unsigned kFirstOutput[4] = {0, 15, 46, 108};
constexpr int64_t kWriteStart = 26;
constexpr int64_t kRingDepth = 256;
constexpr int64_t kIndexModulo = 65536;

// Cycle of a channel's ring write for a round, counted from round 0 of the cadence
int64_t ring_write_cycle(int64_t round, int channel) {
  int residue = channel % 4;
  return kRoundCycles * round + kChannelsPerLane * residue + 4 * (channel / 4) + kWriteStart;
}

// Newest index of a channel that its pair of a beam slot sees in a round, -1 before the first write
int64_t ring_newest(int64_t round, int beam_slot, int channel) {
  int64_t arrival = kRoundCycles * round + kSlotCycles * beam_slot + channel + kPairLatency;
  for (int64_t index = round + 1; index >= 0; index--) {
    int64_t write = ring_write_cycle(index, channel);
    // Release a write at once while no cadence is in the pair stream behind it
    bool seen = write < kPairLatency ? arrival > write : arrival - write >= kChannelsPerLane / 2;
    if (seen) return index;
  }
  return -1;
}

// Whether the ring holds an index, from the newest index and the count of the cadence
bool ring_holds(int64_t newest, int64_t index) {
  if (newest < 0) return false;
  int64_t count = std::min(kRingDepth, newest + 1);
  int64_t age = ((newest - index) % kIndexModulo + kIndexModulo) % kIndexModulo;
  return age < count;
}

// Ideal interpolator: least-squares kernel at the exact fraction
std::array<double, 4> ideal_kernel(double mu) { return interp_kernel_fast(mu); }

// Kernel at a quantized fraction, from a cache
const std::array<double, 4>& kernel_at_fraction(unsigned fraction) {
  static std::vector<std::array<double, 4>> cache;
  if (cache.empty())
    for (int f = 0; f < kFractionSteps; f++) cache.push_back(interp_kernel(f / double(kFractionSteps)));
  return cache[fraction];
}

// Interpolated coefficients of the Beamforming section at a quantized fraction
std::array<double, 4> coefficients_at_fraction(unsigned fraction) {
  const std::array<int, 4>& c = interp_coefficients()[fraction];
  const double one = double(1 << kKernelFractionBits);
  return {c[0] / one, c[1] / one, c[2] / one, c[3] / one};
}

// Ring sample of one tap in the arithmetic a budget mask selects
std::complex<double> tap_value(unsigned mask, const Demodulator::Sample& sample) {
  std::complex<double> value = (mask & kStageDemod) ? sample.unrounded : sample.ideal;
  if (!(mask & kStageRingRound)) return value;
  auto round16 = [](double v) { return std::clamp(std::floor(v + 0.5), -32768.0, 32767.0); };
  return {round16(value.real()), round16(value.imag())};
}

// One pair term in sum units (256 per ring LSB at unit weight), with the stages of the mask bit-exact
std::complex<double> mixed_term(unsigned mask, const Demodulator& demod, int slot, const PairGeometry& pair,
                                int64_t fire_round, double weight) {
  // Select the delay and phase
  const double steps = double(kFractionSteps);
  const double turn = double(1 << kPhaseBits);
  int64_t base;
  double phase;
  double mu = 0.0;
  int grid = -1;  // the fraction when the position lies on the fraction grid
  std::array<double, 4> h;
  if ((mask & kStageGeometry) && (mask & kStageFraction)) {
    base = pair.window_index + 1;
    phase = double(pair.phase);
    grid = int(pair.fraction);
  } else if (mask & (kStagePosition | kStagePhase)) {
    double position = (mask & kStagePosition) ? double(pair.window_index + 1) + pair.fraction / steps : pair.ideal_position;
    double cycles = (mask & kStagePhase) ? double(pair.phase) / turn : pair.ideal_phase;
    base = int64_t(std::floor(position));
    phase = (cycles - std::floor(cycles)) * turn;
    if (mask & kStagePosition)
      grid = int(pair.fraction);
    else
      mu = position - double(base);
  } else {
    double position = (mask & kStageGeometry) ? pair.reference_position : pair.ideal_position;
    double cycles = (mask & kStageGeometry) ? pair.reference_phase : pair.ideal_phase;
    if (mask & kStageFraction) {
      position = std::floor(position * steps + 0.5) / steps;
      cycles = std::floor(cycles * turn + 0.5) / turn;
    }
    base = int64_t(std::floor(position));
    phase = (cycles - std::floor(cycles)) * turn;
    mu = position - double(base);
    if (mask & kStageFraction) grid = int(std::lround(mu * steps));
  }
  if (grid >= 0) {
    h = (mask & kStageKernel) ? coefficients_at_fraction(unsigned(grid)) : kernel_at_fraction(unsigned(grid));
  } else {
    h = interp_kernel_fast(mu);

    // Add the coefficient error of the nearest fraction, so that the position itself stays exact. Past the last
    // fraction the nearest point is fraction 0 of the next sample, whose coefficients are exact.
    long nearest = std::lround(mu * steps);
    if ((mask & kStageKernel) && nearest < kFractionSteps) {
      std::array<double, 4> specified = coefficients_at_fraction(unsigned(nearest));
      const std::array<double, 4>& exact = kernel_at_fraction(unsigned(nearest));
      for (int t = 0; t < 4; t++) h[t] += specified[t] - exact[t];
    }
  }

  // Interpolate
  std::complex<double> v = 0.0;
  for (int t = 0; t < 4; t++) {
    int64_t index = base - 1 + t;
    if (index < fire_round) continue;
    const Demodulator::Sample* sample = demod.sample(slot, index);
    if (sample) v += h[t] * tap_value(mask, *sample);
  }
  if (mask & kStageSampleRound) {
    auto round30 = [](double x) {
      return std::clamp(std::floor(x * 16384.0 + 0.5) / 16384.0, -32768.0, 32768.0 - 1.0 / 16384.0);
    };
    v = {round30(v.real()), round30(v.imag())};
  }

  // Rotate and weight
  double cosine, sine;
  if (mask & kStageRotation) {
    // Take the table's error at the nearest whole phase, so that the phase itself stays exact
    double whole = std::floor(phase + 0.5);
    int table_cosine = 0;
    int table_sine = 0;
    rotation(unsigned(int64_t(whole)) & 0xFFFF, &table_cosine, &table_sine);
    std::complex<double> table(table_cosine / 32768.0, table_sine / 32768.0);
    if (whole != phase) table *= std::polar(1.0, 2.0 * M_PI * (phase - whole) / turn);
    cosine = table.real();
    sine = table.imag();
  } else {
    double angle = 2.0 * M_PI * phase / turn;
    cosine = std::cos(angle);
    sine = std::sin(angle);
  }
  double c = 32768.0 * weight * cosine;
  double s = 32768.0 * weight * sine;
  if (mask & kStageAccumulate) {
    c = std::floor(c + 0.5);
    s = std::floor(s + 0.5);
  }
  double y_i = (v.real() * c - v.imag() * s) / 128.0;
  double y_q = (v.real() * s + v.imag() * c) / 128.0;
  if (mask & kStageAccumulate) return {std::floor(y_i + 0.5), std::floor(y_q + 0.5)};
  return {y_i, y_q};
}

// Beam sample from a slot sum, in sum units
std::complex<double> mixed_renormalize(unsigned mask, std::complex<double> sum, int64_t all, int64_t live,
                                       double ideal_all, double ideal_live) {
  bool exact = mask & kStageWeight;
  if (exact ? live == 0 : ideal_live <= 0.0) return 0.0;
  if (exact ? all == live : ideal_all == ideal_live) return sum;
  double factor = ideal_all / ideal_live;
  if (exact) {
    RenormalizeGain gain = renormalize_gain(all, live);
    factor = std::ldexp(double(gain.g), gain.e - 15);
  }
  std::complex<double> value = sum * factor;
  if (!(mask & kStageAccumulate)) return value;
  auto round32 = [](double x) { return std::clamp(std::floor(x), -2147483648.0, 2147483647.0); };
  return {round32(value.real()), round32(value.imag())};
}

}  // namespace

LineResult ReceiveModel::line(const Config& config, const Line& line, int64_t frame0) {
  LineResult result;
  result.wide = config.out_wide;
  int64_t frames_since = frame0 - acquired_frame_;
  if (frames_since < 0 || frames_since % 4 != 0) throw std::runtime_error("line frame 0 is not on a round");
  int64_t fire_round = frames_since / 4;
  result.fire_round = fire_round;
  TxPlan plan = transmit_plan(config, line);
  result.t0 = plan.t0;

  LineGeometry geometry(config, line, plan.t0, fire_round);
  result.read_lag = geometry.read_lag();
  result.lag_range = geometry.unfit();
  ApodTerms terms = apod_terms(config);
  unsigned beams = line.scan.beams;
  unsigned depth = unsigned(run_length(line.scan.depth, config.decim_log2));

  std::vector<std::vector<int64_t>> beam_i(beams), beam_q(beams);
  std::vector<std::vector<double>> ideal_i(beams), ideal_q(beams), reference_i(beams), reference_q(beams);
  size_t masks = budget_masks.size();
  std::vector<std::vector<std::vector<double>>> mixed_i(masks, std::vector<std::vector<double>>(beams));
  std::vector<std::vector<std::vector<double>>> mixed_q = mixed_i;

  // Double-precision pair: interpolate at a position, rotate by a phase in cycles
  auto double_pair = [&](int slot, double position, double phase, double weight) {
    int64_t base = int64_t(std::floor(position));
    std::array<double, 4> h = ideal_kernel(position - double(base));
    std::complex<double> v = 0.0;
    for (int t = 0; t < 4; t++) {
      int64_t index = base - 1 + t;
      if (index < fire_round) continue;
      const Demodulator::Sample* sample = demod_->sample(slot, index);
      if (sample) v += h[t] * sample->ideal;
    }
    double angle = 2.0 * M_PI * phase;
    return weight * std::complex<double>(std::cos(angle), std::sin(angle)) * v;
  };

  for (unsigned n = 0; n < depth; n++) {
    geometry.step(n);
    int64_t round = fire_round + geometry.read_lag() + n;
    demod_->run_to_round(config, frames_, round);

    for (unsigned b = 0; b < beams; b++) {
      const BeamPoint& point = geometry.beam(b);
      std::complex<int64_t> sum = 0;
      int64_t all = 0;
      int64_t live = 0;
      std::complex<double> ideal_sum = 0.0, reference_sum = 0.0;
      double ideal_all = 0.0, ideal_live = 0.0, reference_all = 0.0, reference_live = 0.0;
      std::vector<std::complex<double>> mixed_sum(masks, 0.0);

      // Weights of every pair, and the part of the integer delay error shared by the aperture
      std::array<ApodResult, 128> apods;
      double shared_weight = 0.0;
      double shared_position = 0.0;
      double shared_phase = 0.0;
      for (int slot = 0; slot < 128; slot++) {
        const PairGeometry& pair = geometry.pair(b, slot);
        int element = config.channel_map[slot] & 127;
        apods[slot] = apodize(config, terms, element, n, pair.range, point.x, point.z, point.center_x64,
                              point.ideal_center_x);
        if (!apods[slot].in_aperture) continue;
        shared_weight += apods[slot].ideal_weight;
        shared_position += apods[slot].ideal_weight * (pair.reference_position - pair.ideal_position);
        shared_phase += apods[slot].ideal_weight * (pair.reference_phase - pair.ideal_phase);
      }
      if (shared_weight > 0.0) {
        shared_position /= shared_weight;
        shared_phase /= shared_weight;
      }

      for (int slot = 0; slot < 128; slot++) {
        const PairGeometry& pair = geometry.pair(b, slot);
        const ApodResult& apod = apods[slot];
        bool weighted = apod.in_aperture && !apod.dead && apod.weight != 0;

        // Window taps and their classification against the ring
        std::array<std::complex<int>, 4> taps{};
        bool out_of_window = false;
        int64_t newest = ring_newest(round, int(b), slot % kChannelsPerLane);
        for (int t = 0; t < 4; t++) {
          if ((pair.tap_before_start >> t) & 1) continue;
          int64_t index = pair.window_index + t;
          if (!ring_holds(newest, index)) {
            out_of_window = true;
            continue;
          }
          const Demodulator::Sample* sample = demod_->sample(slot, index);
          if (!sample) throw std::runtime_error("demodulator history too short");
          taps[t] = sample->exact;
        }
        if (weighted && out_of_window)
          result.out_of_window_events.push_back(kRoundCycles * (int64_t(geometry.read_lag()) + n) +
                                                kSlotCycles * b + slot % kChannelsPerLane + kPairLatency +
                                                kEchoLatency);
        bool is_live = apod.in_aperture && !apod.dead && !(weighted && out_of_window);
        unsigned w = is_live ? apod.weight : 0;
        if (apod.in_aperture) all += apod.weight;
        live += w;
        sum += pair_term(taps, pair.fraction, pair.phase, w);

        // Same pair in double precision, with the same aperture and liveness decisions
        if (apod.in_aperture) {
          ideal_all += apod.ideal_weight;
          reference_all += apod.reference_weight;
        }
        if (!is_live) continue;
        for (size_t k = 0; k < masks; k++) {
          double weight = (budget_masks[k] & kStageWeight) ? w / 32768.0 : apod.ideal_weight;
          unsigned mask = budget_masks[k];
          if (mask & (kStageSharedDelay | kStageElementDelay)) {
            // Split the integer delay error into its aperture mean and the rest
            PairGeometry split = pair;
            bool shared = mask & kStageSharedDelay;
            split.ideal_position =
                shared ? pair.ideal_position + shared_position : pair.reference_position - shared_position;
            split.ideal_phase = shared ? pair.ideal_phase + shared_phase : pair.reference_phase - shared_phase;
            mixed_sum[k] += mixed_term(mask, *demod_, slot, split, fire_round, weight);
            continue;
          }
          mixed_sum[k] += mixed_term(mask, *demod_, slot, pair, fire_round, weight);
        }
        ideal_live += apod.ideal_weight;
        reference_live += apod.reference_weight;
        ideal_sum += double_pair(slot, pair.ideal_position, pair.ideal_phase, apod.ideal_weight);
        reference_sum += double_pair(slot, pair.reference_position, pair.reference_phase, apod.reference_weight);
      }

      // Beam samples; one output LSB is 256 ring LSB
      std::complex<int64_t> sample = renormalize(sum, all, live);
      beam_i[b].push_back(sample.real());
      beam_q[b].push_back(sample.imag());
      std::complex<double> ideal = ideal_live > 0 ? ideal_sum * (ideal_all / ideal_live) / 256.0 : 0.0;
      std::complex<double> reference =
          reference_live > 0 ? reference_sum * (reference_all / reference_live) / 256.0 : 0.0;
      ideal_i[b].push_back(ideal.real());
      ideal_q[b].push_back(ideal.imag());
      reference_i[b].push_back(reference.real());
      reference_q[b].push_back(reference.imag());
      for (size_t k = 0; k < masks; k++) {
        std::complex<double> value =
            mixed_renormalize(budget_masks[k], mixed_sum[k], all, live, ideal_all, ideal_live);
        mixed_i[k][b].push_back(value.real());
        mixed_q[k][b].push_back(value.imag());
      }
    }
  }
  demod_->forget_before(fire_round - 512);

  // Mark the line with the events that reach jbf_out by its closing token. The last sample of the last beam
  // closes it, or the end marker on its last input when it keeps no output. The pairs of the rounds after its
  // last output are read later, and their events mark no line (Output stream, Line packets).
  unsigned kept = samples_per_beam(config, line);
  int64_t close_input = int64_t(depth) - 1;
  if (kept > 0)
    close_input =
        int64_t(kFirstOutput[config.decim_log2 & 3]) + (int64_t(1) << config.decim_log2) * (int64_t(kept) - 1);
  int64_t last_beam = int64_t(std::min(beams, 4u)) - 1;
  result.close_cycle = kRoundCycles * (int64_t(geometry.read_lag()) + close_input) + kSlotCycles * last_beam +
                       kChannelsPerLane - 1 + kPairLatency + kEchoLatency + kSumLatency + kPostLatency;
  result.lost_pairs = result.out_of_window_events.size();
  if (!result.out_of_window_events.empty()) {
    int64_t first = *std::min_element(result.out_of_window_events.begin(), result.out_of_window_events.end());
    result.out_of_window = first <= result.close_cycle;
    result.out_of_window_unsettled =
        first > result.close_cycle - kCloseMargin && first <= result.close_cycle + kCloseMargin;
  }

  // Post filter and gain per beam, then interleave
  std::vector<PostOutput> out_i(beams), out_q(beams), ref_i(beams), ref_q(beams);
  const std::vector<int>& hb2 = hb2_coefficients();
  for (unsigned b = 0; b < beams; b++) {
    out_i[b] = post_component(beam_i[b], ideal_i[b], config.decim_log2, config.out_gain, hb2);
    out_q[b] = post_component(beam_q[b], ideal_q[b], config.decim_log2, config.out_gain, hb2);
    ref_i[b] = post_component(beam_i[b], reference_i[b], config.decim_log2, config.out_gain, hb2);
    ref_q[b] = post_component(beam_q[b], reference_q[b], config.decim_log2, config.out_gain, hb2);
    result.saturated |= out_i[b].saturated || out_q[b].saturated;
    result.wide_saturated |= out_i[b].wide_saturated || out_q[b].wide_saturated;
  }
  result.mixed_i.assign(masks, {});
  result.mixed_q.assign(masks, {});
  for (size_t k = 0; k < masks; k++) {
    bool round_filter = budget_masks[k] & kStagePost;
    bool round_output = budget_masks[k] & kStageOutput;
    std::vector<std::vector<double>> post_i(beams), post_q(beams);
    for (unsigned b = 0; b < beams; b++) {
      post_i[b] =
          post_mixed(mixed_i[k][b], config.decim_log2, config.out_gain, round_filter, round_output, config.out_wide);
      post_q[b] =
          post_mixed(mixed_q[k][b], config.decim_log2, config.out_gain, round_filter, round_output, config.out_wide);
    }
    for (unsigned m = 0; m < kept; m++)
      for (unsigned b = 0; b < beams; b++) {
        result.mixed_i[k].push_back(post_i[b][m]);
        result.mixed_q[k].push_back(post_q[b][m]);
      }
  }
  for (unsigned m = 0; m < kept; m++)
    for (unsigned b = 0; b < beams; b++) {
      result.i.push_back(out_i[b].exact[m]);
      result.q.push_back(out_q[b].exact[m]);
      result.wide_i.push_back(out_i[b].wide[m]);
      result.wide_q.push_back(out_q[b].wide[m]);
      result.unrounded_i.push_back(out_i[b].unrounded[m]);
      result.unrounded_q.push_back(out_q[b].unrounded[m]);
      result.ideal_i.push_back(out_i[b].ideal[m]);
      result.ideal_q.push_back(out_q[b].ideal[m]);
      result.reference_i.push_back(ref_i[b].ideal[m]);
      result.reference_q.push_back(ref_q[b].ideal[m]);
    }
  return result;
}

}  // namespace jbf
