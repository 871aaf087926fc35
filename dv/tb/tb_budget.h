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

// Scatterers of a use-case scene over the lines of a configuration, at the stated levels
void build_scene(EchoScene& scene, const jbf::Config& config, const SceneSpec& spec, std::mt19937_64& rng);

// Frame of a configuration through the model alone, echoes at the model's own timing
class ModelFrame {
 public:
  ModelFrame(const jbf::Config& config, const EchoScene& scene, uint64_t noise_seed);
  std::vector<jbf::Line> lines;
  std::vector<jbf::LineResult> run(const std::vector<unsigned>& masks);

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

}  // namespace tb
