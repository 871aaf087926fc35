// Imaging bench shared by the use-case and reset tests

#pragma once

#include <vector>

#include "../model/jbf_model.h"
#include "tb_env.h"
#include "tb_judge.h"
#include "tb_tests.h"

namespace tb {

struct UseCase {
  unsigned beams = 1;
  unsigned lines = 1;
  unsigned depth = 256;
  unsigned pri = 0;  // rounds, 0 picks one from the depth
  double focus_mm = 15.8;
  double pitch_mm = 0.3;
  double centre_mhz = 5.0;
};

jbf::Config use_case_config(const UseCase& use_case);
unsigned longest_line(const jbf::Config& config);
// Acoustic centre of a pattern after its first edge, in core cycles
double edge_centroid(const jbf::Pattern& pattern);
// Open the echoes of a line on the front ends, shared over the elements that its plan fires
void open_line_echoes(Env& env, const jbf::Config& config, const jbf::Line& line);
void setup_scene(Env& env, const jbf::Config& config, const std::string& kind, double speckle);

class FrameAdapter : public jbf::FrameSource {
 public:
  explicit FrameAdapter(FrontEnds& frontends) : frontends_(frontends) { silence_.fill(0); }
  const std::array<int16_t, 128>& frame(int64_t global) override;
  int64_t first_frame = 0;  // frames before it were never presented
  // Frames that the receive front released in place of the slot's own, per lane
  const std::map<int64_t, std::array<int64_t, kLanes>>* substitutions = nullptr;

 private:
  const std::array<int16_t, 128>& presented(int64_t global) {
    return global < first_frame ? silence_ : frontends_.frame(global);
  }
  FrontEnds& frontends_;
  std::array<int16_t, 128> silence_;
  std::array<int16_t, 128> mixed_;
};

struct LineReport {
  unsigned packet;
  uint64_t mismatches;
  double signal;
  double noise;
  std::vector<BeamError> beams;
};

class Bench {
 public:
  explicit Bench(Env& env);

  Env& env;
  jbf::Config config;
  FrameAdapter frames;
  jbf::ReceiveModel model;
  unsigned uncertain_lines = 0;
  int64_t acquired_frame = -1;   // frame k taken at acquisition
  int64_t round0_cycle = -1;     // estimated start of round 0
  int64_t round0_correction = 0; // cycles added to the predicted round 0, zero unless a test moves it
  int64_t fire_offset = -1;       // cycle of the round in which lines fire
  int first_release_slot = 0;    // slot of round 0 that releases frame k
  bool release_slot_forced = false;
  int acquire_residue = -1;       // frame index k modulo 4 at acquisition, -1 for any
  int tolerance_lsb = 0;          // allowed difference from the bit-exact model
  bool dump_mismatches = false;   // write packet<N>.txt for a packet that differs
  unsigned frame_counter = 0;

  std::vector<jbf::Line> lines;  // expected, in firing order
  std::vector<int64_t> line_frame0;
  size_t firings_seen = 0;
  size_t packets_checked = 0;
  bool check_samples = true;
  bool verbose = true;
  bool continuous = false;
  bool ignore_firings = false;

  // Per-packet handling: full check unless listed
  enum Policy { kCheckAll = 0, kLaneEvent = 1, kFramingOnly = 2, kLaneEventChecked = 3 };
  std::vector<int> policy;
  int policy_for(size_t index) const { return index < policy.size() ? policy[index] : kCheckAll; }
  void forget_in_flight();

  double signal_power = 0.0;
  double noise_power = 0.0;
  double exact_geometry_noise = 0.0;
  double model_noise = 0.0;  // bit-exact model against the double-precision model
  double peak_magnitude = 0.0;
  uint64_t exact_mismatches = 0;
  uint64_t samples_compared = 0;
  std::vector<LineReport> reports;

  void start(const jbf::Config& initial);
  void acquire(int64_t frames_ahead);
  void follow_acquisition();  // take round 0 and frame k of the model's latest acquisition
  void apply(const jbf::Config& next);
  void expect_frame(unsigned firing_count);
  void run_single_frame(uint64_t limit);
  void drain(uint64_t limit);
  double snr_db() const;
  double exact_geometry_snr_db() const;

  // Point reflector calibration of SYS_OFFSET; returns the programmed value
  uint32_t calibrate(const jbf::Config& imaging);
  double calibration_peak = 0.0;

  // Lines in flight as the sequencer sees them, from each fire to the start of line round L + depth
  struct Flight {
    int64_t fire_cycle;
    int64_t end_cycle;
  };
  std::vector<Flight> flights;
  bool drive_idle = true;  // drive the receive-front model's idle input from the flights
  // Expect a packet's lane-event flag where the model had a lane event under its line, instead of
  // taking it from the policy; the samples are still compared
  bool lane_events_from_model = false;

 private:
  void on_firing_open(const Firing& firing);
  void on_firing(const Firing& firing);
  void on_packet(const jbf::Packet& packet);
  int64_t frame0_for(const Firing& firing, const jbf::Line& line);
};

}  // namespace tb
