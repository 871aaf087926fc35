// Front-end and echo models

#include "tb_frontend.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace tb {

std::array<float, 128>& EchoScene::row(int64_t frame) {
  if (field_.empty()) field_base_ = frame;
  while (frame < field_base_) {
    field_.emplace_front();
    field_.front().fill(0.0f);
    field_base_--;
  }
  while (frame >= field_base_ + int64_t(field_.size())) {
    field_.emplace_back();
    field_.back().fill(0.0f);
  }
  return field_[frame - field_base_];
}

double EchoScene::value(int64_t frame, int element) const {
  if (frame < field_base_ || frame >= field_base_ + int64_t(field_.size())) return 0.0;
  return field_[frame - field_base_][element];
}

void EchoScene::forget_before(int64_t frame) {
  while (!field_.empty() && field_base_ < frame) {
    field_.pop_front();
    field_base_++;
  }
}

int64_t EchoScene::add_firing(const std::vector<int64_t>& edge_cycle, const std::vector<int>& first_sign,
                              double centroid_cycles) {
  const double grid = 8.0;  // one core cycle
  const double reach = 4.0 * sigma_fine;
  const double omega = 2.0 * M_PI * cycles_per_fine;
  int fired = 0;
  for (int64_t edge : edge_cycle) fired += edge >= 0;
  if (fired == 0) return INT64_MAX;

  // Tabulate the pulse at quarter-fine resolution
  const int table_step = 4;
  const int half = int(std::ceil(reach)) * table_step;
  std::vector<double> pulse(2 * half + 1);
  for (int k = -half; k <= half; k++) {
    double t = double(k) / table_step;
    pulse[k + half] = std::exp(-t * t / (2 * sigma_fine * sigma_fine)) * std::cos(omega * t);
  }

  int64_t first_frame = INT64_MAX;
  for (const Scatterer& scatterer : scatterers) {
    // Incident waveform at the scatterer on the core-cycle grid
    std::vector<double> arrival;
    std::vector<int> sign;
    for (size_t e = 0; e < edge_cycle.size(); e++) {
      if (edge_cycle[e] < 0) continue;
      double distance = std::hypot(scatterer.x - element_x[e], scatterer.z - element_z[e]);
      arrival.push_back(8.0 * (edge_cycle[e] + centroid_cycles) + distance);
      sign.push_back(first_sign[e]);
    }
    double earliest = *std::min_element(arrival.begin(), arrival.end());
    double latest = *std::max_element(arrival.begin(), arrival.end());
    int64_t grid_first = int64_t(std::floor((earliest - reach) / grid));
    int64_t grid_last = int64_t(std::ceil((latest + reach) / grid));
    std::vector<double> incident(grid_last - grid_first + 1, 0.0);
    for (size_t a = 0; a < arrival.size(); a++) {
      int64_t k0 = int64_t(std::ceil((arrival[a] - reach) / grid));
      int64_t k1 = int64_t(std::floor((arrival[a] + reach) / grid));
      for (int64_t k = k0; k <= k1; k++) {
        int index = int(std::lround((k * grid - arrival[a]) * table_step)) + half;
        if (index < 0 || index > 2 * half) continue;
        incident[k - grid_first] += sign[a] * pulse[index];
      }
    }

    // Echo at every element, sampled at the frame instants
    double weight = scatterer.amplitude / fired;
    for (size_t e = 0; e < element_x.size(); e++) {
      double distance = std::hypot(scatterer.x - element_x[e], scatterer.z - element_z[e]);
      int64_t frame0 = int64_t(std::ceil((grid_first * grid + distance) / 128.0));
      int64_t frame1 = int64_t(std::floor((grid_last * grid + distance) / 128.0));
      first_frame = std::min(first_frame, frame0);
      for (int64_t frame = frame0; frame <= frame1; frame++) {
        double position = (frame * 128.0 - distance) / grid - grid_first;
        int64_t k = int64_t(std::floor(position));
        if (k < 0 || k + 1 >= int64_t(incident.size())) continue;
        double mu = position - k;
        double sample = incident[k] * (1 - mu) + incident[k + 1] * mu;
        row(frame)[e] += float(weight * sample);
      }
    }
  }
  return first_frame;
}

FrontEnds::FrontEnds() {
  for (int slot = 0; slot < 128; slot++) slot_element[slot] = slot;
}

// Deterministic noise per sample, so a frame reads the same whenever it is built
int16_t FrontEnds::quantize(double value, int64_t global, int slot) const {
  if (only_slot >= 0 && slot != only_slot) return 0;
  uint64_t hash = uint64_t(global) * 0x9E3779B97F4A7C15ull ^ uint64_t(slot) * 0xC2B2AE3D27D4EB4Full ^ noise_seed;
  hash ^= hash >> 31;
  hash *= 0xBF58476D1CE4E5B9ull;
  hash ^= hash >> 29;
  double uniform = double(hash >> 11) / double(1ull << 53) - 0.5;
  double tone = tone_amplitude * std::cos(2.0 * M_PI * tone_cycles_per_frame * double(global));
  double scaled = value * scene.amplitude_scale + tone + noise_lsb * 3.46 * uniform;
  long code = std::lround(scaled);
  return int16_t(std::clamp(code, -8192L, 8191L));
}

bool FrontEnds::have_frame(int64_t global) const {
  return !recorded_.empty() && global >= recorded_base_ && global < recorded_base_ + int64_t(recorded_.size());
}

const std::array<int16_t, 128>& FrontEnds::frame(int64_t global) {
  if (recorded_.empty()) recorded_base_ = global;
  if (global < recorded_base_) throw std::runtime_error("frame requested before the recording start");
  while (global >= recorded_base_ + int64_t(recorded_.size())) {
    int64_t next = recorded_base_ + int64_t(recorded_.size());
    std::array<int16_t, 128> samples;
    for (int slot = 0; slot < 128; slot++)
      samples[slot] = quantize(scene.value(next, slot_element[slot]), next, slot);
    recorded_.push_back(samples);
    presented_max = std::max(presented_max, next);
  }
  return recorded_[global - recorded_base_];
}

FrameOut FrontEnds::next_frame(int lane) {
  LaneDrive& drive = lanes[lane];
  FrameOut out{};
  int64_t global = drive.rise_count - drive.lag;
  drive.rise_count++;
  out.frame = global;
  out.valid = drive.present && global >= drive.first_frame && !(global >= drive.skip_first && global <= drive.skip_last);
  if (!out.valid) return out;
  const std::array<int16_t, 128>& samples = frame(global);
  for (int channel = 0; channel < 16; channel++) out.samples[channel] = samples[lane * 16 + channel];
  int64_t indexed = global >= drive.stuck_first && global <= drive.stuck_last ? drive.stuck_first : global;
  out.index = uint8_t(indexed + drive.index_shift + index_base);
  return out;
}

}  // namespace tb
