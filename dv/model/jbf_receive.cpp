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

void ReceiveModel::acquired(int64_t acquired_frame) {
  acquired_frame_ = acquired_frame;
  demod_->reset(acquired_frame);
}

namespace {

// Ideal interpolator: least-squares kernel at the exact fraction
std::array<double, 4> ideal_kernel(double mu) { return interp_kernel(mu); }

}  // namespace

LineResult ReceiveModel::line(const Config& config, const Line& line, int64_t frame0) {
  LineResult result;
  int64_t frames_since = frame0 - acquired_frame_;
  if (frames_since < 0 || frames_since % 4 != 0) throw std::runtime_error("line frame 0 is not on a round");
  int64_t fire_round = frames_since / 4;
  result.fire_round = fire_round;
  TxPlan plan = transmit_plan(config, line);
  result.t0 = plan.t0;

  LineGeometry geometry(config, line, plan.t0, fire_round);
  result.read_lag = geometry.read_lag();
  ApodTerms terms = apod_terms(config);
  unsigned beams = line.scan.beams;
  unsigned depth = line.scan.depth;

  std::vector<std::vector<int64_t>> beam_i(beams), beam_q(beams);
  std::vector<std::vector<double>> ideal_i(beams), ideal_q(beams), reference_i(beams), reference_q(beams);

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

      for (int slot = 0; slot < 128; slot++) {
        const PairGeometry& pair = geometry.pair(b, slot);
        int element = config.channel_map[slot] & 127;
        ApodResult apod = apodize(config, terms, element, n, pair.range, point.x, point.z, point.center_x,
                                  point.ideal_center_x);
        bool weighted = apod.in_aperture && !apod.dead && apod.weight != 0;

        // Window taps and their classification against the ring
        std::array<std::complex<int>, 4> taps{};
        bool out_of_window = false;
        for (int t = 0; t < 4; t++) {
          if ((pair.tap_before_start >> t) & 1) continue;
          int64_t index = pair.window_index + t;
          bool held = index >= round - 255 && index <= round - 2 && index >= 0;
          bool unknown = (index >= round - 256 && index <= round) && !held && index >= 0;
          if (held) {
            const Demodulator::Sample* sample = demod_->sample(slot, index);
            if (!sample) throw std::runtime_error("demodulator history too short");
            taps[t] = sample->exact;
          } else {
            out_of_window = true;
            if (unknown && weighted) result.uncertain = true;
          }
        }
        if (weighted && out_of_window) result.out_of_window = true;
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
    }
  }
  demod_->forget_before(fire_round - 512);

  // Post filter and gain per beam, then interleave
  unsigned kept = samples_per_beam(config, line);
  std::vector<PostOutput> out_i(beams), out_q(beams), ref_i(beams), ref_q(beams);
  const std::vector<int>& hb2 = hb2_coefficients();
  for (unsigned b = 0; b < beams; b++) {
    out_i[b] = post_component(beam_i[b], ideal_i[b], config.decim_log2, config.out_gain, hb2);
    out_q[b] = post_component(beam_q[b], ideal_q[b], config.decim_log2, config.out_gain, hb2);
    ref_i[b] = post_component(beam_i[b], reference_i[b], config.decim_log2, config.out_gain, hb2);
    ref_q[b] = post_component(beam_q[b], reference_q[b], config.decim_log2, config.out_gain, hb2);
    result.saturated |= out_i[b].saturated || out_q[b].saturated;
  }
  for (unsigned m = 0; m < kept; m++)
    for (unsigned b = 0; b < beams; b++) {
      result.i.push_back(out_i[b].exact[m]);
      result.q.push_back(out_q[b].exact[m]);
      result.ideal_i.push_back(out_i[b].ideal[m]);
      result.ideal_q.push_back(out_q[b].ideal[m]);
      result.reference_i.push_back(ref_i[b].ideal[m]);
      result.reference_q.push_back(ref_q[b].ideal[m]);
    }
  return result;
}

}  // namespace jbf
