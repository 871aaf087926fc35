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
  int fired = 0;
  for (int64_t edge : edge_cycle) fired += edge >= 0;
  if (fired == 0) return INT64_MAX;
  std::vector<Emitter> emitters;
  for (size_t e = 0; e < edge_cycle.size(); e++)
    if (edge_cycle[e] >= 0) emitters.push_back({int(e), edge_cycle[e], first_sign[e]});
  int was_fired = fired_;
  double was_centroid = centroid_;
  fired_ = fired;
  centroid_ = centroid_cycles;
  int64_t first = add_emitters(emitters, INT64_MIN, nullptr);
  fired_ = was_fired;
  centroid_ = was_centroid;
  return first;
}

void EchoScene::open_firing(int fired, double centroid_cycles) {
  open_ = fired > 0;
  fired_ = fired;
  centroid_ = centroid_cycles;
  pending_.clear();
  due_frame_ = INT64_MAX;

  // Find each element's shortest round trip, which bounds how soon its echoes can arrive
  nearest_path_.assign(element_x.size(), 1e30);
  for (const Scatterer& scatterer : scatterers) {
    double back = 1e30;
    for (size_t e = 0; e < element_x.size(); e++)
      back = std::min(back, std::hypot(scatterer.x - element_x[e], scatterer.z - element_z[e]));
    for (size_t e = 0; e < element_x.size(); e++) {
      double out = std::hypot(scatterer.x - element_x[e], scatterer.z - element_z[e]);
      nearest_path_[e] = std::min(nearest_path_[e], out + back);
    }
  }
}

void EchoScene::element_fired(int element, int64_t edge_cycle, int sign) {
  if (!open_ || scatterers.empty() || element < 0 || element >= int(element_x.size())) return;
  pending_.push_back({element, edge_cycle, sign});

  // Flush a frame early, so that rounding of the bound never lets a frame be built without its echo
  double earliest = 8.0 * (double(edge_cycle) + centroid_) + nearest_path_[element] - 4.0 * sigma_fine;
  due_frame_ = std::min(due_frame_, int64_t(std::floor(earliest / 128.0)) - 1);
}

int64_t EchoScene::flush(int64_t built, double* lost_peak) {
  due_frame_ = INT64_MAX;
  if (pending_.empty()) return INT64_MAX;
  std::vector<Emitter> emitters;
  emitters.swap(pending_);
  return add_emitters(emitters, built, lost_peak);
}

void EchoScene::close_firing() {
  pending_.clear();
  due_frame_ = INT64_MAX;
  open_ = false;
}

int64_t EchoScene::add_emitters(const std::vector<Emitter>& emitters, int64_t built, double* lost_peak) {
  const double grid = 8.0;  // one core cycle
  const double reach = 4.0 * sigma_fine;
  const double omega = 2.0 * M_PI * cycles_per_fine;
  if (emitters.empty() || fired_ == 0) return INT64_MAX;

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
    // Incident waveform at the scatterer on the core-cycle grid, each element from its own edge
    std::vector<double> arrival;
    for (const Emitter& emitter : emitters) {
      double distance = std::hypot(scatterer.x - element_x[emitter.element], scatterer.z - element_z[emitter.element]);
      arrival.push_back(8.0 * (double(emitter.edge) + centroid_) + distance);
    }
    double earliest = *std::min_element(arrival.begin(), arrival.end());
    double latest = *std::max_element(arrival.begin(), arrival.end());

    // Keep a zero point either side, so that echoes added in parts sum to the echo of the whole firing
    int64_t grid_first = int64_t(std::floor((earliest - reach) / grid)) - 1;
    int64_t grid_last = int64_t(std::ceil((latest + reach) / grid)) + 1;
    std::vector<double> incident(grid_last - grid_first + 1, 0.0);
    for (size_t a = 0; a < arrival.size(); a++) {
      int64_t k0 = int64_t(std::ceil((arrival[a] - reach) / grid));
      int64_t k1 = int64_t(std::floor((arrival[a] + reach) / grid));
      for (int64_t k = k0; k <= k1; k++) {
        int index = int(std::lround((k * grid - arrival[a]) * table_step)) + half;
        if (index < 0 || index > 2 * half) continue;
        incident[k - grid_first] += emitters[a].sign * pulse[index];
      }
    }

    // Echo at every element, sampled at the frame instants
    double weight = scatterer.amplitude / fired_;
    for (size_t e = 0; e < element_x.size(); e++) {
      double distance = std::hypot(scatterer.x - element_x[e], scatterer.z - element_z[e]);
      int64_t frame0 = int64_t(std::ceil((grid_first * grid + distance) / 128.0));
      int64_t frame1 = int64_t(std::floor((grid_last * grid + distance) / 128.0));
      for (int64_t frame = frame0; frame <= frame1; frame++) {
        double position = (frame * 128.0 - distance) / grid - grid_first;
        int64_t k = int64_t(std::floor(position));
        if (k < 0 || k + 1 >= int64_t(incident.size())) continue;
        double mu = position - k;
        double sample = incident[k] * (1 - mu) + incident[k + 1] * mu;
        if (sample == 0.0) continue;
        row(frame)[e] += float(weight * sample);
        first_frame = std::min(first_frame, frame);
        if (frame <= built && lost_peak)
          *lost_peak = std::max(*lost_peak, std::fabs(weight * sample) * amplitude_scale);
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
  double tone = 0.0;
  if (global >= tone_first_frame && global <= tone_last_frame)
    tone = tone_amplitude * std::cos(2.0 * M_PI * tone_cycles_per_frame * double(global));
  double scaled = value * scene.amplitude_scale + tone + dc_offset + noise_lsb * 3.46 * uniform;
  long code = std::lround(scaled);
  return int16_t(std::clamp(code, -8192L, 8191L));
}

void FrontEnds::open_echoes(int fired, double centroid_cycles) {
  if (scene.firing_open()) close_echoes();
  scene.open_firing(fired, centroid_cycles);
  timing_ = EchoTiming{};
}

EchoTiming FrontEnds::close_echoes() {
  flush_echoes();
  scene.close_firing();
  EchoTiming timing = timing_;
  timing_ = EchoTiming{};
  return timing;
}

// A touched frame that is already built keeps its samples, so the echo is counted late
void FrontEnds::flush_echoes() {
  int64_t first = scene.flush(presented_max, &timing_.lost_peak);
  if (first == INT64_MAX) return;
  timing_.parts++;
  timing_.first_frame = std::min(timing_.first_frame, first);
  if (first <= presented_max) {
    timing_.late = true;
    timing_.presented = presented_max;
  }
}

bool FrontEnds::have_frame(int64_t global) const {
  return !recorded_.empty() && global >= recorded_base_ && global < recorded_base_ + int64_t(recorded_.size());
}

const std::array<int16_t, 128>& FrontEnds::frame(int64_t global) {
  if (recorded_.empty()) recorded_base_ = global;
  if (global < recorded_base_) throw std::runtime_error("frame requested before the recording start");
  while (global >= recorded_base_ + int64_t(recorded_.size())) {
    int64_t next = recorded_base_ + int64_t(recorded_.size());
    if (next >= scene.due_frame()) flush_echoes();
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
