// Front-end and echo models

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <random>
#include <vector>

namespace tb {

struct Scatterer {
  double x;  // fine units
  double z;
  double amplitude;
};

// Acoustic scene: element geometry, scatterers and the echo field they return
class EchoScene {
 public:
  std::vector<double> element_x;
  std::vector<double> element_z;
  std::vector<Scatterer> scatterers;
  double cycles_per_fine = 0.0;   // centre frequency
  double sigma_fine = 600.0;      // pulse envelope
  double amplitude_scale = 3000;  // ADC counts per unit echo

  // Add the echoes of a whole firing, given each element's first edge in core cycles and the acoustic
  // centroid of its pattern after that edge; returns the first frame touched.
  int64_t add_firing(const std::vector<int64_t>& edge_cycle, const std::vector<int>& first_sign,
                     double centroid_cycles);

  // The same firing element by element, as the pulsers fire. The echoes of an element wait until a frame
  // that they can reach is about to be built, and each firing's echo is shared over its fired elements.
  void open_firing(int fired, double centroid_cycles);
  void element_fired(int element, int64_t edge_cycle, int sign);
  int64_t due_frame() const { return due_frame_; }
  // Add the pending echoes; frames up to built are already built, and their largest added sample is lost
  int64_t flush(int64_t built = INT64_MIN, double* lost_peak = nullptr);
  void close_firing();
  bool firing_open() const { return open_; }

  double value(int64_t frame, int element) const;
  void forget_before(int64_t frame);

 private:
  struct Emitter {
    int element;
    int64_t edge;
    int sign;
  };

  std::deque<std::array<float, 128>> field_;
  int64_t field_base_ = 0;
  bool open_ = false;
  int fired_ = 0;
  double centroid_ = 0.0;
  std::vector<Emitter> pending_;
  std::vector<double> nearest_path_;  // per element, shortest path to a scatterer and back to any element
  int64_t due_frame_ = INT64_MAX;

  std::array<float, 128>& row(int64_t frame);
  int64_t add_emitters(const std::vector<Emitter>& emitters, int64_t built, double* lost_peak);
};

struct LaneDrive {
  int lag = 0;                 // whole frames between sampling and arrival
  bool present = true;         // drive frames at all
  int64_t index_shift = 0;     // added to the frame index (slip tests)
  int64_t rise_count = 0;
  int64_t first_frame = 0;     // no frame before this global frame
  int64_t skip_first = -1;     // frames from skip_first to skip_last are not presented
  int64_t skip_last = -1;
  int64_t stuck_first = -1;    // frames from stuck_first to stuck_last carry the index of stuck_first
  int64_t stuck_last = -1;
};

// Echo timing of one firing, from its first edge to its close
struct EchoTiming {
  int64_t first_frame = INT64_MAX;  // first frame its echoes touch
  int64_t presented = -1;           // last frame built when they touched a frame already built
  int parts = 0;                    // times its echoes were added
  double lost_peak = 0.0;           // largest echo sample added to a frame already built, LSB
  bool late = false;
};

struct FrameOut {
  bool valid;
  uint8_t index;
  int16_t samples[16];
  int64_t frame;
};

class FrontEnds {
 public:
  FrontEnds();
  EchoScene scene;
  LaneDrive lanes[8];
  std::array<int, 128> slot_element;  // element carried by each lane-channel slot
  uint8_t index_base = 0;
  double noise_lsb = 1.0;
  int only_slot = -1;  // drive a single lane-channel slot, zero elsewhere
  double tone_amplitude = 0.0;  // continuous wave added to every slot
  double tone_cycles_per_frame = 0.0;
  int64_t tone_first_frame = INT64_MIN;  // the tone starts and stops abruptly at these global frames
  int64_t tone_last_frame = INT64_MAX;
  double dc_offset = 0.0;  // input LSB added to every slot
  uint64_t noise_seed = 1;
  int64_t presented_max = -1;

  FrameOut next_frame(int lane);
  const std::array<int16_t, 128>& frame(int64_t global);  // by slot
  bool have_frame(int64_t global) const;
  int64_t first_recorded() const { return recorded_base_; }
  int64_t last_recorded() const { return recorded_base_ + int64_t(recorded_.size()) - 1; }
  int16_t quantize(double value, int64_t global, int slot) const;

  // Echoes of the firing on the pulsers, added before the first frame they reach is built
  void open_echoes(int fired, double centroid_cycles);
  EchoTiming close_echoes();

 private:
  EchoTiming timing_;
  void flush_echoes();
  std::deque<std::array<int16_t, 128>> recorded_;
  int64_t recorded_base_ = 0;
};

}  // namespace tb
