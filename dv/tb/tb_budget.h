// Use case 1 scenes and the model-only frame

#pragma once

#include <string>
#include <vector>

#include "../model/jbf_model.h"
#include "tb_bench.h"

namespace tb {

// Echo levels of the accuracy figure, at the front end
constexpr double kPointPeakDbfs = -6.0;
constexpr double kSpeckleRmsDbfs = -20.0;
// Strongest double-precision output of the frame, as a fraction of the 16-bit range (-1 dBFS)
constexpr double kOutputPeak = 0.89;

struct SceneSpec {
  std::string kind = "point";  // point, speckle or both
  double speckle_dbfs = kSpeckleRmsDbfs;
  double point_dbfs = kPointPeakDbfs;
  double depth_mm = 46.0;
};

// Band of the echo pulse a scene generates, where its spectrum is within 20 dB of its peak, MHz
struct EchoBand {
  double low = 0.0;
  double high = 0.0;
  double peak = 0.0;
};

EchoBand echo_band(const EchoScene& scene);

// Set every slot's gain trim by the rule of Demodulation, Scaling and headroom, from the scene's echo band and
// the programmed carrier; returns the trim
unsigned trim_by_band(jbf::Config& config, const EchoScene& scene, const std::string& name);

// Scatterers of a use-case scene over the lines of a configuration, at the stated levels
void build_scene(EchoScene& scene, const jbf::Config& config, const SceneSpec& spec, std::mt19937_64& rng);

// Exact axis of a beam as the Geometry section defines it
jbf::BeamGeometry beam_axis(const jbf::Config& config, const jbf::Line& line, unsigned beam);

// Point targets on the axis of every beam of every line, or speckle over the beams, at the stated levels
void build_beam_scene(EchoScene& scene, const jbf::Config& config, const std::string& kind, std::mt19937_64& rng);

// Frame of a configuration through the model alone, echoes at the model's own timing
class ModelFrame {
 public:
  // Each line fires fire_delay core cycles into its round, so that the true SYS_OFFSET is 8 fire_delay
  ModelFrame(const jbf::Config& config, const EchoScene& scene, uint64_t noise_seed, double tone = 0.0,
             int64_t fire_delay = 0);
  std::vector<jbf::Line> lines;
  std::vector<jbf::LineResult> run(const std::vector<unsigned>& masks, uint32_t sys_offset = 0);

 private:
  jbf::Config config_;
  FrontEnds frontends_;
  std::vector<int64_t> frame0_;
};

// Largest output magnitude of the double-precision model over the frame
double ideal_peak(const std::vector<jbf::LineResult>& results);

// Output gain that puts the frame's strongest echo at kOutputPeak of full scale
uint16_t output_gain_for(const jbf::Config& config, const EchoScene& scene);

struct LineSnr {
  double signal = 0.0;
  double noise = 0.0;
  double db() const;
};

// Figure of the requirement: per beam and line, double-precision power over error power
std::vector<LineSnr> beam_line_snr(const jbf::LineResult& result, unsigned beams, const std::vector<double>& i,
                                   const std::vector<double>& q);

struct BudgetRow {
  const char* stage;
  unsigned mask;
};

// Worst line and beam of every row of a frame through the model alone
struct BudgetResult {
  std::vector<double> worst;  // per row, dB
  std::vector<double> frame;  // per row, every line and beam together
  std::vector<double> at_line;  // per row, on the worst line and beam before the output word
  std::string line_where;
  double exact_worst = 999.0;
  double exact_frame = 999.0;  // whole frame, every line and beam
  std::string exact_where;
  uint64_t differ = 0;  // samples of the all-stage row unequal to the bit-exact model
  bool saturated = false;
  bool out_of_window = false;
  double exact_peak = 0.0;
  double ideal_peak = 0.0;
};
BudgetResult measure_budget(const jbf::Config& config, const EchoScene& scene, const std::vector<BudgetRow>& rows,
                            uint64_t noise_seed, double tone = 0.0);

}  // namespace tb
