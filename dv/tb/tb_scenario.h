// Imaging scenarios of the use-case and read-lag tests

#pragma once

#include <cmath>
#include <functional>
#include <string>
#include <vector>

#include "../../sw/jbf_regs.h"
#include "../model/jbf_stages.h"
#include "tb_bench.h"
#include "tb_budget.h"

namespace tb {

#ifdef JBF_ERR_LAG_RANGE_MASK
constexpr uint32_t kErrLagRange = JBF_ERR_LAG_RANGE_MASK;
#else
constexpr uint32_t kErrLagRange = 1u << 10;
#endif

constexpr uint32_t kErrClipped = JBF_ERR_CLIPPED_MASK;

constexpr double kFinePerMm = jbf::kFinePerMetre * 1e-3;
constexpr double kFocusStep = 64.0 * 128.0;  // fine units per focus step

inline int32_t fine(double mm) { return int32_t(std::lround(mm * kFinePerMm)); }
inline unsigned focus_units(double mm) { return unsigned(std::lround(mm * kFinePerMm / kFocusStep)); }
inline int quarter_degrees(double degrees) { return int(std::lround(degrees * 4.0)); }

// Probes
jbf::Config base_config(double centre_mhz);
jbf::Config linear_probe(double pitch_fine, double centre_mhz);
jbf::Config phased_probe(double centre_mhz);
jbf::Config curved_probe(double radius_mm, double pitch_mm, double centre_mhz);

// Table entries
jbf::ScanEntry scan_entry(unsigned beams, unsigned spacing, unsigned depth, int tx_angle = 0);
jbf::FiringEntry firing_entry(unsigned mode, unsigned scan_index, int origin, int angle, unsigned focus);
jbf::Config calibration_for(const jbf::Config& probe, double focus_mm);
void add_polar_points(std::vector<Scatterer>& scatterers, double origin_mm, const std::vector<double>& degrees,
                      const std::vector<double>& ranges_mm, unsigned depth);
void add_beam_points(std::vector<Scatterer>& scatterers, const jbf::Config& config, double first_mm);

// What the model predicts for a line before it runs, from the Geometry, Apodization and Echo ring sections
struct LineForecast {
  uint64_t weighted = 0;
  uint64_t before_start = 0;     // weighted pairs with a tap before the firing's first sample
  uint64_t out_of_window = 0;    // weighted pairs with a tap the ring does not hold
  uint64_t disputed = 0;         // weighted pairs with a tap where the ring rule of the bench model differs
  uint64_t entered = 0;          // pairs whose element enters the aperture after sample 0
  uint64_t on_round = 0;         // weighted pairs with a held tap on the index of their own round
  uint64_t past_round = 0;       // weighted pairs with a tap on the index after their round
  unsigned first_out_of_window = UINT32_MAX;
  std::vector<int64_t> lost_cycles;  // schedule cycle of each of those pairs, from cycle 0 of the fire round
  unsigned read_lag = 0;
  bool unfit = false;
  double worst_excess_rounds = -1e9;  // latest tap beyond the newest sample, rounds
  int edge_angle = 0;                 // outermost beam angle, 1/128 degree
};

LineForecast forecast_line(const jbf::Config& config, const jbf::Line& line);

// Peak and RMS of the echo field of a set of scatterers at unit amplitude scale, every firing of the list fired alone
struct FieldLevel {
  double peak = 0.0;
  double rms = 0.0;
};

FieldLevel field_level(const jbf::Config& config, const EchoScene& model, const std::vector<Scatterer>& scatterers);

// Output gain as a user programs it: the bit-exact model of the same frame at unit gain, scaled so that its
// strongest output magnitude lands at kGainTarget
constexpr double kGainTarget = 16384.0;

struct GainForecast {
  uint16_t gain = 0x0100;
  double exact_peak = 0.0;  // bit-exact model at unit gain, LSB
  double ideal_peak = 0.0;  // double-precision model at unit gain, LSB
  bool saturated = false;   // the unit-gain frame itself saturates
  size_t not_finite = 0;    // double-precision samples that are not finite
};

GainForecast forecast_gain(const jbf::Config& config, const EchoScene& scene, double tone);

// Stage budget of a test's own frame through the model alone, printed as worst line and whole frame per stage
void print_scene_budget(const std::string& name, const jbf::Config& config, const EchoScene& scene, uint64_t noise_seed,
                        double tone);

// Rows of the scene budget, one stage bit-exact each, then all stages without and with the output rounding
std::vector<BudgetRow> scene_budget_rows();

// Budget rows of the lines a test judged, from the frames the block received
class LineBudget {
 public:
  LineBudget() : rows_(scene_budget_rows()) {}
  std::vector<unsigned> masks() const;
  // Add the beams of one judged line, over the first count samples of its packet
  void add(const std::string& where, const jbf::LineResult& result, unsigned beams, size_t count);
  // Print every row on the worst line and beam before the output word
  void print(const std::string& name) const;

 private:
  struct Entry {
    std::string where;
    std::vector<double> db;
  };
  std::vector<BudgetRow> rows_;
  std::vector<Entry> entries_;
};

// One imaging frame through the top with every check of the bench
struct Scenario {
  std::string name;
  jbf::Config imaging;
  jbf::Config calibration;
  std::vector<Scatterer> scatterers;
  bool keep_sys_offset_zero = false;  // program SYS_OFFSET 0 after calibrating
  double tone = 0.0;                  // continuous wave into every channel after calibration
  bool expect_out_of_window = false;
  bool expect_lag_range = false;      // some line's spread does not fit the ring; flags follow the model
  bool ring_edge_taps = false;        // weighted taps reach past the range that Echo ring, Limits guarantees
  bool snr_check = true;
  uint64_t min_before_start = 0;
  uint64_t min_entered = 0;
  std::function<void(jbf::Config&)> adjust;  // last change to the imaging list, after SYS_OFFSET and gain
};

struct Outcome;

// Checks that need the bench still running, after the frame
using ScenarioFinish = std::function<void(const Outcome&)>;

struct Outcome {
  std::vector<LineForecast> forecasts;
  uint32_t oow_count = 0;
  uint32_t err = 0;
  bool any_trailer_oow = false;
  std::vector<bool> trailer_oow;  // per packet of the frame, in firing order
  std::vector<bool> trailer_lag_range;
};

// Image on a probe, calibrated by a focused shot at 15 mm on the same probe
Scenario scenario_on(const char* name, const jbf::Config& probe, const Args& args);
Outcome run_scenario(Env& env, const Args& args, Scenario& scenario, const ScenarioFinish& finish = nullptr);

}  // namespace tb
