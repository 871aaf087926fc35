// Apodization unit test

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_apod.h"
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

constexpr int kRoundCycles = 4 * kChannels;
constexpr int kElements = 128;
constexpr int kLatency = 15;
constexpr long kWatchdogCycles = 2000000;

// Packed field layout
constexpr int kFractionW = 14;
constexpr int kPairW = 79 + kFractionW;
constexpr int kWeightedW = kPairW + 18;
constexpr int kCoordW = 21;
constexpr int kCoordFracW = 6;
constexpr int kBeamGeomW = 94;
constexpr int kNuBits = 18;
constexpr int64_t kNuOne = int64_t{1} << kNuBits;

enum PairKind { kPairIdle = 0, kPairData = 1, kPairAbort = 2 };
enum Window { kRect = 0, kHann = 1, kTukey = 2, kWindowReserved = 3 };
enum ArrayType { kLinear = 0, kCurved = 1, kPhased = 2, kArrayReserved = 3 };

struct Pair {
  int kind = kPairIdle;
  int beam = 0;
  int channel = 0;
  int sample = 0;
  int first = 0;
  int last = 0;
  int window_index = 0;
  int tap_before_start = 0;
  int fraction = 0;
  int phase = 0;
  int range = 0;
};

// Field offsets of pair_t, least significant first
void pack_pair(uint32_t* words, int lsb, const Pair& pair) {
  put_bits(words, lsb + 0, 21, pair.range);
  put_bits(words, lsb + 21, 16, pair.phase);
  put_bits(words, lsb + 37, kFractionW, pair.fraction);
  put_bits(words, lsb + 37 + kFractionW, 4, pair.tap_before_start);
  put_bits(words, lsb + 41 + kFractionW, 16, pair.window_index);
  put_bits(words, lsb + 57 + kFractionW, 1, pair.last);
  put_bits(words, lsb + 58 + kFractionW, 1, pair.first);
  put_bits(words, lsb + 59 + kFractionW, 12, pair.sample);
  put_bits(words, lsb + 71 + kFractionW, 4, pair.channel);
  put_bits(words, lsb + 75 + kFractionW, 2, pair.beam);
  put_bits(words, lsb + 77 + kFractionW, 2, pair.kind);
}

Pair unpack_pair(const uint32_t* words, int lsb) {
  Pair pair;
  pair.range = get_bits(words, lsb + 0, 21);
  pair.phase = get_bits(words, lsb + 21, 16);
  pair.fraction = get_bits(words, lsb + 37, kFractionW);
  pair.tap_before_start = get_bits(words, lsb + 37 + kFractionW, 4);
  pair.window_index = get_bits(words, lsb + 41 + kFractionW, 16);
  pair.last = get_bits(words, lsb + 57 + kFractionW, 1);
  pair.first = get_bits(words, lsb + 58 + kFractionW, 1);
  pair.sample = get_bits(words, lsb + 59 + kFractionW, 12);
  pair.channel = get_bits(words, lsb + 71 + kFractionW, 4);
  pair.beam = get_bits(words, lsb + 75 + kFractionW, 2);
  pair.kind = get_bits(words, lsb + 77 + kFractionW, 2);
  return pair;
}

bool same_pair(const Pair& a, const Pair& b) {
  return a.kind == b.kind && a.beam == b.beam && a.channel == b.channel && a.sample == b.sample &&
         a.first == b.first && a.last == b.last && a.window_index == b.window_index &&
         a.tap_before_start == b.tap_before_start && a.fraction == b.fraction &&
         a.phase == b.phase && a.range == b.range;
}

struct Config {
  int array_type = kLinear;
  int64_t curve_radius = 0;
  int fnumber = 32;
  int window = kHann;
  int taper = 128;
  int cos_limit = 0;
  int64_t element_x[kElements] = {};
  int64_t element_z[kElements] = {};
  int element_x_frac[kElements] = {};
  int element_z_frac[kElements] = {};
  int channel_map[kElements] = {};
  bool dead[kElements] = {};
  int element_last = kElements - 1;
};

struct Geometry {
  int64_t point_x = 0;
  int64_t point_z = 0;
  int64_t center_x = 0;
  int64_t center_z = 0;
  int center_x_frac = 0;
};

struct Expected {
  Pair pair;
  int in_aperture = 0;
  int dead = 0;
  int weight = 0;
  bool lateral = false;
  bool on_edge = false;
  bool past_edge = false;
};

// Reference model written from the Apodization section

int64_t saturate_normal(int64_t value) {
  if (value > 32767) return 32767;
  if (value < -32767) return -32767;
  return value;
}

// Reciprocal with a 20-bit mantissa (19 fraction bits), two Newton-Raphson steps from a 16-entry seed
Recip reference_recip20(uint32_t value) {
  static uint32_t seed[16];
  static bool ready = false;
  if (!ready) {
    for (int i = 0; i < 16; i++) seed[i] = static_cast<uint32_t>(std::floor(std::ldexp(1.0, 24) / (33 + 2 * i) + 0.5));
    ready = true;
  }
  uint64_t x = value == 0 ? 1 : value;
  int lead = 63 - __builtin_clzll(x);
  uint64_t mant = ((x << 19) >> lead) & 0xFFFFF;
  uint64_t y = seed[(mant >> 15) & 15];
  for (int step = 0; step < 2; step++) {
    uint64_t product = mant * y;
    uint64_t error = (((1ull << 39) - 1 - product) >> 19) & 0xFFFFF;
    y = ((y * error) >> 19) & 0xFFFFF;
  }
  return {static_cast<uint32_t>(y), lead};
}

struct WindowTable {
  int value[256];
  int slope[256];
  WindowTable() {
    int table[257];
    for (int i = 0; i <= 256; i++) {
      table[i] = static_cast<int>(std::floor(32768.0 * 0.5 * (1.0 + std::cos(M_PI * i / 256.0)) + 0.5));
    }
    for (int i = 0; i < 256; i++) {
      value[i] = table[i];
      slope[i] = table[i + 1] - table[i];
    }
  }
};

class ApodModel {
 public:
  explicit ApodModel(const Config& cfg) : cfg_(cfg) {
    bool curved = cfg.array_type == kCurved;
    int bits = 0;
    for (int b = 0; b < 24; b++) {
      if ((cfg.curve_radius >> b) & 1) bits = b + 1;
    }
    shift_ = 0;
    int64_t scaled = 16384;
    if (curved) {
      shift_ = bits > 15 ? bits - 15 : 0;
      scaled = (cfg.curve_radius >> shift_) & 0x7FFF;
    }
    cos_scaled_ = ((static_cast<int64_t>(cfg.cos_limit) * scaled) >> 16) & 0x7FFF;
    threshold_ = kNuOne - cfg.taper * 1024;
    taper_recip_ = reference_recip20(cfg.taper);
    for (int e = 0; e < kElements; e++) {
      if (curved) {
        normal_x_[e] = saturate_normal(floor_shift(cfg.element_x[e], shift_));
        normal_z_[e] = saturate_normal(floor_shift(cfg.element_z[e] + cfg.curve_radius, shift_));
      } else {
        normal_x_[e] = 0;
        normal_z_[e] = 16384;
      }
    }
  }

  Expected evaluate(int lane, const Pair& pair, const Geometry& geom) const {
    Expected out;
    out.pair = pair;
    if (pair.kind != kPairData) return out;
    int element = cfg_.channel_map[lane * 16 + pair.channel];
    int64_t ex = cfg_.element_x[element];
    int64_t ez = cfg_.element_z[element];
    int64_t ex64 = ex * 64 + cfg_.element_x_frac[element];
    int64_t center64 = geom.center_x * 64 + geom.center_x_frac;
    out.dead = cfg_.dead[element] ? 1 : 0;

    // Aperture and directivity
    int64_t lateral = std::llabs(ex64 - center64);
    int64_t aperture = lateral * cfg_.fnumber;
    int64_t half_width = static_cast<int64_t>(pair.sample) << 17;
    int64_t dx = floor_shift(geom.point_x - ex, 6);
    int64_t dz = floor_shift(geom.point_z - ez, 6);
    int64_t dot = dx * normal_x_[element] + dz * normal_z_[element];
    int64_t limit = cos_scaled_ * (pair.range >> 6);
    out.lateral = aperture <= half_width;
    out.on_edge = cfg_.fnumber != 0 && aperture == half_width;
    out.past_edge = cfg_.fnumber != 0 && aperture > half_width && aperture - cfg_.fnumber <= half_width;
    bool directive = dot >= limit;
    out.in_aperture = (out.lateral && directive) ? 1 : 0;

    // Normalized position
    Recip nu_recip = reference_recip20(pair.sample);
    uint64_t nu_aperture = (static_cast<uint64_t>(aperture) >> nu_recip.shift) & (kNuOne - 1);
    uint64_t nu_product = nu_aperture * nu_recip.mantissa;
    int64_t nu = (nu_product >> (2 * kNuBits)) != 0 ? kNuOne - 1 : ((nu_product >> kNuBits) & (kNuOne - 1));

    // Taper position
    int64_t offset = nu - threshold_;
    uint64_t taper_product = static_cast<uint64_t>(offset & (kNuOne - 1)) * taper_recip_.mantissa;
    uint64_t taper_arg = taper_product >> (11 + (taper_recip_.shift & 7));
    if (taper_arg > static_cast<uint64_t>(kNuOne - 1)) taper_arg = kNuOne - 1;

    int64_t argument = nu;
    bool flat = true;
    if (cfg_.window == kHann) {
      flat = false;
    } else if (cfg_.window == kTukey) {
      argument = static_cast<int64_t>(taper_arg);
      flat = offset <= 0;
    }
    static const WindowTable table;
    int index = static_cast<int>(argument >> 10);
    int step = static_cast<int>(argument & 1023);
    int64_t weight = table.value[index] + floor_shift(static_cast<int64_t>(table.slope[index]) * step + 512, 10);
    if (flat) weight = 0x8000;
    out.weight = out.in_aperture ? static_cast<int>(weight & 0xFFFF) : 0;
    return out;
  }

 private:
  Config cfg_;
  int shift_ = 0;
  int64_t cos_scaled_ = 0;
  int64_t threshold_ = 0;
  Recip taper_recip_{};
  int64_t normal_x_[kElements] = {};
  int64_t normal_z_[kElements] = {};
};

// Harness
struct Options {
  std::string test = "random";
  uint64_t seed = 1;
};

class Harness : public unit_bench::ClockedHarness<Vtb_apod> {
 public:
  explicit Harness(const Options& options)
      : ClockedHarness(kWatchdogCycles), options_(options), rng_(options.seed) {}

  bool run() {
    if (!check_references()) return false;
    reset();
    int configs = 24;
    for (int index = 0; index < configs && failures_ == 0; index++) {
      Config cfg = make_config(index);
      apply_config(cfg);
      ApodModel model(cfg);
      idle_cycles(200);
      run_line(cfg, model, index);
      idle_cycles(kLatency + 8);
      std::printf("[%8ld] config %d done: array %d window %d F %d taper %d cos %d, %ld pairs checked\n",
                  cycle_, index, cfg.array_type, cfg.window, cfg.fnumber, cfg.taper, cfg.cos_limit,
                  checked_);
    }
    return failures_ == 0 && check_coverage();
  }

  // Bounds that the Apodization section states for the reciprocal and the window table
  bool check_references() {
    double worst_recip = 0.0;
    bool above = false;
    for (uint32_t x = 1; x < (1u << 20); x++) {
      Recip r = reference_recip20(x);
      double exact = std::ldexp(1.0, 19 + r.shift) / x;
      worst_recip = std::max(worst_recip, (exact - r.mantissa) / exact);
      above = above || r.mantissa > exact;
    }
    static const WindowTable table;
    double worst_window = 0.0;
    for (int64_t u = 0; u < kNuOne; u++) {
      int64_t w = table.value[u >> 10] + floor_shift(static_cast<int64_t>(table.slope[u >> 10]) * (u & 1023) + 512, 10);
      double exact = 16384.0 * (1.0 + std::cos(M_PI * u / kNuOne));
      worst_window = std::max(worst_window, std::fabs(w - exact) / 32768.0);
    }
    std::printf("references: 20-bit reciprocal relative error %.3g (bound 5.8e-06)%s, window %.3g of full scale "
                "(bound 3.4e-05)\n",
                worst_recip, above ? ", above the exact value" : "", worst_window);
    if (worst_recip >= 5.8e-6 || above) return fail_now("20-bit reciprocal outside its stated bound");
    if (worst_window >= 3.4e-5) return fail_now("window interpolation outside its stated bound");
    return true;
  }

 private:
  Config make_config(int index) {
    Config cfg;
    std::uniform_int_distribution<int> coin(0, 1);
    const std::string& test = options_.test;
    if (test == "curved" || (test == "random" && index % 3 == 1)) {
      cfg.array_type = kCurved;
    } else if (test == "phased" || (test == "random" && index % 3 == 2)) {
      cfg.array_type = kPhased;
    } else {
      cfg.array_type = kLinear;
    }
    if (test == "random" && index % 12 == 11) cfg.array_type = kArrayReserved;
    cfg.window = index % 3;
    if (test == "random" && index % 12 == 7) cfg.window = kWindowReserved;
    if (test == "hann") cfg.window = kHann;
    if (test == "tukey") cfg.window = kTukey;
    cfg.taper = std::uniform_int_distribution<int>(0, 255)(rng_);
    if (index % 12 == 1) cfg.taper = 0;
    cfg.fnumber = std::uniform_int_distribution<int>(12, 48)(rng_);
    if (index % 4 == 2) cfg.fnumber = 16 << coin(rng_);
    if (index % 12 == 5 && test == "random") cfg.fnumber = 0;
    if (test == "wide") cfg.fnumber = std::uniform_int_distribution<int>(1, 6)(rng_);
    cfg.cos_limit = coin(rng_) ? std::uniform_int_distribution<int>(20000, 60000)(rng_) : 0;
    if (cfg.array_type == kCurved) cfg.cos_limit = std::uniform_int_distribution<int>(40000, 62000)(rng_);

    // Element positions in fine units (128 per RF sample, about 41 um), off the whole-unit grid
    double pitch = std::uniform_real_distribution<double>(500.0, 1200.0)(rng_);
    if (test == "wide") pitch = std::uniform_real_distribution<double>(8000.0, 16300.0)(rng_);
    std::uniform_real_distribution<double> jitter(-0.5, 0.5);
    if (cfg.array_type == kCurved) {
      cfg.curve_radius = std::uniform_int_distribution<int64_t>(100000, 400000)(rng_);
      double step = pitch / cfg.curve_radius;
      for (int e = 0; e < kElements; e++) {
        double angle = (e - 63.5) * step;
        place(cfg, e, cfg.curve_radius * std::sin(angle) + jitter(rng_),
              cfg.curve_radius * std::cos(angle) - cfg.curve_radius + jitter(rng_));
      }
    } else {
      cfg.curve_radius = std::uniform_int_distribution<int64_t>(0, (1 << 24) - 1)(rng_);
      for (int e = 0; e < kElements; e++) place(cfg, e, (e - 63.5) * pitch + jitter(rng_), jitter(rng_));
    }

    // Force the extreme fractions on a few elements
    for (int count = 0; count < 8; count++) {
      int e = std::uniform_int_distribution<int>(0, kElements - 1)(rng_);
      int fraction = coin(rng_) ? -32 : 31;
      if (coin(rng_)) {
        cfg.element_x_frac[e] = fraction;
      } else {
        cfg.element_z_frac[e] = fraction;
      }
    }

    // Channel map and dead elements, one of them near the centre
    std::vector<int> order(kElements);
    for (int e = 0; e < kElements; e++) order[e] = e;
    std::shuffle(order.begin(), order.end(), rng_);
    for (int slot = 0; slot < kElements; slot++) cfg.channel_map[slot] = order[slot];
    for (int e = 0; e < kElements; e++) cfg.dead[e] = std::uniform_int_distribution<int>(0, 15)(rng_) == 0;
    cfg.dead[std::uniform_int_distribution<int>(56, 71)(rng_)] = true;
    return cfg;
  }

  // Split a position into whole fine units and a signed fraction in 1/64 unit, as ELEMENT_X holds it
  static void program(double position, int64_t* whole, int* fraction) {
    int64_t steps = std::llround(std::ldexp(position, 6));
    *whole = floor_shift(steps + 32, 6);
    *fraction = static_cast<int>(steps - *whole * 64);
  }

  static void place(Config& cfg, int element, double x, double z) {
    program(x, &cfg.element_x[element], &cfg.element_x_frac[element]);
    program(z, &cfg.element_z[element], &cfg.element_z_frac[element]);
  }

  void apply_config(const Config& cfg) {
    top_->array_type = cfg.array_type;
    top_->curve_radius = static_cast<uint32_t>(cfg.curve_radius);
    top_->fnumber = cfg.fnumber;
    top_->window = cfg.window;
    top_->tukey_taper = cfg.taper;
    top_->cos_limit = cfg.cos_limit;
    for (int e = 0; e < kElements; e++) {
      put_bits(&top_->element_x[0], e * kCoordW, kCoordW, static_cast<uint64_t>(cfg.element_x[e]));
      put_bits(&top_->element_z[0], e * kCoordW, kCoordW, static_cast<uint64_t>(cfg.element_z[e]));
      put_bits(&top_->element_x_frac[0], e * kCoordFracW, kCoordFracW, static_cast<uint64_t>(cfg.element_x_frac[e]));
      put_bits(&top_->element_z_frac[0], e * kCoordFracW, kCoordFracW, static_cast<uint64_t>(cfg.element_z_frac[e]));
      put_bits(&top_->channel_map[0], e * 7, 7, cfg.channel_map[e]);
      put_bits(&top_->dead_mask[0], e, 1, cfg.dead[e] ? 1 : 0);
    }
  }

  void clear_inputs() override {
    for (int lane = 0; lane < kLanes; lane++) pack_pair(&top_->pair_in[0], lane * kPairW, Pair());
    put_bits(&top_->beam_in[0], kBeamGeomW - 1, 1, 0);
  }

  void check_outputs() override {
    auto found = expected_.find(cycle_);
    for (int lane = 0; lane < kLanes; lane++) {
      int lsb = lane * kWeightedW;
      Pair got = unpack_pair(&top_->pair_out[0], lsb + 18);
      int in_aperture = get_bits(&top_->pair_out[0], lsb + 17, 1);
      int dead = get_bits(&top_->pair_out[0], lsb + 16, 1);
      int weight = get_bits(&top_->pair_out[0], lsb, 16);
      if (found == expected_.end()) {
        if (got.kind != kPairIdle || in_aperture != 0 || dead != 0 || weight != 0) {
          fail("unexpected token or flags at cycle " + std::to_string(cycle_));
        }
        continue;
      }
      const Expected& want = found->second[lane];
      bool ok = got.kind == want.pair.kind;
      if (want.pair.kind != kPairIdle) {
        ok = ok && same_pair(got, want.pair) && in_aperture == want.in_aperture &&
             dead == want.dead && weight == want.weight;
      }
      if (!ok) {
        char text[256];
        std::snprintf(text, sizeof text,
                      "cycle %ld lane %d beam %d channel %d sample %d: got kind %d ap %d dead %d "
                      "weight %d, expected kind %d ap %d dead %d weight %d",
                      cycle_, lane, want.pair.beam, want.pair.channel, want.pair.sample, got.kind,
                      in_aperture, dead, weight, want.pair.kind, want.in_aperture, want.dead,
                      want.weight);
        std::printf("mismatch: %s\n", text);
        fail(text);
      }
      if (want.pair.kind == kPairData) checked_++;
    }
    if (found != expected_.end()) expected_.erase(found);
  }

  Geometry beam_geometry(const Config& cfg, int beam, int sample, double origin, double angle) {
    Geometry geom;
    double ox = origin + beam * 2000.0;
    double oz = 0.0;
    double direction = angle;
    if (cfg.array_type == kCurved) {
      double arc = origin / static_cast<double>(cfg.curve_radius) + beam * 0.02;
      ox = cfg.curve_radius * std::sin(arc);
      oz = cfg.curve_radius * std::cos(arc) - cfg.curve_radius;
      direction = arc + angle;
    }
    double px = ox + 256.0 * sample * std::sin(direction);
    double pz = oz + 256.0 * sample * std::cos(direction);
    geom.point_x = std::llround(px);
    geom.point_z = std::llround(pz);

    // Centre to 1/64 unit, on the array or at the beam origin
    int64_t center64 = 0;
    if (cfg.array_type == kCurved) {
      geom.center_x = std::llround(ox);
      geom.center_z = std::llround(oz);
      center64 = std::llround(std::ldexp(ox, 6));
    } else {
      int64_t first64 = cfg.element_x[0] * 64 + cfg.element_x_frac[0];
      int64_t last64 = cfg.element_x[cfg.element_last] * 64 + cfg.element_x_frac[cfg.element_last];
      int64_t low = std::min(cfg.element_x[0], cfg.element_x[cfg.element_last]);
      int64_t high = std::max(cfg.element_x[0], cfg.element_x[cfg.element_last]);
      geom.center_x = std::min(std::max(geom.point_x, low), high);
      int64_t exact64 = std::llround(std::ldexp(px, 6));
      center64 = std::min(std::max(exact64, std::min(first64, last64)), std::max(first64, last64));
    }
    set_center(geom, center64);
    return geom;
  }

  // Split a centre in 1/64 unit into center_x and a fraction in -32 to 32, keeping center_x where it can
  static void set_center(Geometry& geom, int64_t center64) {
    int64_t fraction = center64 - geom.center_x * 64;
    if (fraction < -32 || fraction > 32) {
      geom.center_x = floor_shift(center64 + 32, 6);
      fraction = center64 - geom.center_x * 64;
    }
    geom.center_x_frac = static_cast<int>(fraction);
  }

  // Move the centre so that one element lies at the lateral edge of the aperture, just inside or just outside
  void centre_on_edge(const Config& cfg, Geometry& geom, int element, int sample) {
    if (cfg.fnumber == 0) return;
    int64_t reach = (static_cast<int64_t>(sample) << 17) / cfg.fnumber;
    reach += std::uniform_int_distribution<int>(0, 1)(rng_);
    int64_t side = std::uniform_int_distribution<int>(0, 1)(rng_) ? 1 : -1;
    int64_t center64 = cfg.element_x[element] * 64 + cfg.element_x_frac[element] + side * reach;
    if (std::llabs(floor_shift(center64 + 32, 6)) >= (int64_t{1} << (kCoordW - 1))) return;
    set_center(geom, center64);
    edges_forced_++;
  }

  void drive_geometry(int beam, const Geometry& geom) {
    uint32_t* words = &top_->beam_in[0];
    put_bits(words, 0, 7, static_cast<uint64_t>(geom.center_x_frac));
    put_bits(words, 7, 21, static_cast<uint64_t>(geom.center_z));
    put_bits(words, 28, 21, static_cast<uint64_t>(geom.center_x));
    put_bits(words, 49, 21, static_cast<uint64_t>(geom.point_z));
    put_bits(words, 70, 21, static_cast<uint64_t>(geom.point_x));
    put_bits(words, 91, 2, beam);
    put_bits(words, 93, 1, 1);
  }

  // One or two lines of rounds with per-round geometry
  void run_line(const Config& cfg, const ApodModel& model, int index) {
    std::uniform_int_distribution<int> any(0, 65535);
    int beams = std::uniform_int_distribution<int>(1, kBeams)(rng_);
    int lead = std::uniform_int_distribution<int>(2 * kChannels, kRoundCycles)(rng_);
    int rounds = 40;
    int start_sample = (options_.test == "near" || index % 8 == 0) ? 0 :
        std::uniform_int_distribution<int>(1, 600)(rng_);
    int sample_step = (options_.test == "near" || index % 8 == 0) ? 1 :
        std::uniform_int_distribution<int>(1, 40)(rng_);
    bool abort_line = (options_.test == "abort") || index % 6 == 3;
    int abort_round = abort_line ? std::uniform_int_distribution<int>(5, rounds - 5)(rng_) : -1;
    int abort_cycle = std::uniform_int_distribution<int>(0, kChannels * beams - 1)(rng_);
    double origin = std::uniform_real_distribution<double>(-20000.0, 20000.0)(rng_);
    bool edge_rounds = options_.test == "edge" || index % 4 == 2;
    if (options_.test == "wide") {
      start_sample = std::uniform_int_distribution<int>(1000, 3000)(rng_);
      sample_step = std::uniform_int_distribution<int>(1, 25)(rng_);
    }
    double angle_limit = cfg.array_type == kPhased ? 0.78 : 0.35;
    double angle = std::uniform_real_distribution<double>(-angle_limit, angle_limit)(rng_);

    // Geometry per round and beam, then the schedule of one line
    int lines = abort_line ? 2 : 1;
    for (int line = 0; line < lines; line++) {
      std::map<long, std::pair<int, Geometry>> geometry_at;
      std::vector<std::vector<Geometry>> geometry(rounds, std::vector<Geometry>(beams));
      long base = cycle_ + 80;
      for (int round = 0; round < rounds; round++) {
        int sample = start_sample + round * sample_step;
        for (int beam = 0; beam < beams; beam++) {
          geometry[round][beam] = beam_geometry(cfg, beam, sample, origin, angle);
          if (std::uniform_int_distribution<int>(0, 7)(rng_) == 0) {
            Geometry& geom = geometry[round][beam];
            geom.center_x_frac = std::uniform_int_distribution<int>(0, 1)(rng_) ? 32 : -32;
          }
          if (edge_rounds && std::uniform_int_distribution<int>(0, 2)(rng_) == 0) {
            int slot = std::uniform_int_distribution<int>(0, kLanes * kChannels - 1)(rng_);
            centre_on_edge(cfg, geometry[round][beam], cfg.channel_map[(slot / kChannels) * 16 + slot % kChannels],
                           sample);
          }
          geometry_at[base + round * kRoundCycles + beam * kChannels - lead] = {beam, geometry[round][beam]};
        }
      }
      std::vector<int> previous(kLanes * kChannels * 4, -1);
      long end = base + rounds * kRoundCycles;
      bool aborted = false;
      for (long now = cycle_; now < end && !aborted; now = cycle_) {
        clear_inputs();
        auto geo = geometry_at.find(now);
        if (geo != geometry_at.end()) drive_geometry(geo->second.first, geo->second.second);
        long offset = now - base;
        if (offset >= 0) {
          int round = static_cast<int>(offset / kRoundCycles);
          int slot = static_cast<int>((offset % kRoundCycles) / kChannels);
          int channel = static_cast<int>(offset % kChannels);
          bool abort_now = line == 0 && round == abort_round && (offset % kRoundCycles) == abort_cycle;
          std::vector<Expected> want(kLanes);
          if (abort_now) {
            for (int lane = 0; lane < kLanes; lane++) {
              Pair pair;
              pair.kind = kPairAbort;
              pair.beam = slot;
              pair.channel = any(rng_) % kChannels;
              pair.sample = any(rng_) & 0xFFF;
              pair.range = any(rng_);
              pack_pair(&top_->pair_in[0], lane * kPairW, pair);
              want[lane].pair = pair;
            }
            expected_[now + kLatency] = want;
            aborted = true;
          } else if (slot < beams) {
            int sample = start_sample + round * sample_step;
            const Geometry& geom = geometry[round][slot];
            for (int lane = 0; lane < kLanes; lane++) {
              Pair pair;
              pair.kind = kPairData;
              pair.beam = slot;
              pair.channel = channel;
              pair.sample = sample;
              pair.first = round == 0;
              pair.last = round == rounds - 1;
              pair.window_index = any(rng_);
              pair.tap_before_start = any(rng_) & 15;
              pair.fraction = any(rng_) & ((1 << kFractionW) - 1);
              pair.phase = any(rng_);
              int element = cfg.channel_map[lane * 16 + channel];
              double ddx = static_cast<double>(geom.point_x - cfg.element_x[element]);
              double ddz = static_cast<double>(geom.point_z - cfg.element_z[element]);
              pair.range = static_cast<int>(std::floor(std::sqrt(ddx * ddx + ddz * ddz)));
              if (pair.range > (1 << 21) - 1) pair.range = (1 << 21) - 1;
              pack_pair(&top_->pair_in[0], lane * kPairW, pair);
              want[lane] = model.evaluate(lane, pair, geom);
              tally(cfg, lane, pair, geom, want[lane], previous);
            }
            expected_[now + kLatency] = want;
          }
        }
        step();
        if (failures_ != 0) return;
      }
      if (aborted) {
        idle_cycles(std::uniform_int_distribution<int>(1, 90)(rng_));
        start_sample = std::uniform_int_distribution<int>(0, 50)(rng_);
      }
    }
  }

  void tally(const Config& cfg, int lane, const Pair& pair, const Geometry& geom, const Expected& want,
             std::vector<int>& previous) {
    int key = (lane * kChannels + pair.channel) * 4 + pair.beam;
    if (previous[key] == 0 && want.in_aperture == 1) entered_++;
    previous[key] = want.in_aperture;
    if (want.in_aperture && want.dead && want.weight > 0) dead_in_aperture_++;
    if (want.lateral && !want.in_aperture && cfg.array_type == kCurved) directivity_cut_++;
    if (want.in_aperture && want.weight > 0 && want.weight < 0x8000) tapered_[cfg.window]++;
    if (want.in_aperture) in_aperture_[cfg.window]++;
    if (want.on_edge && want.in_aperture) on_edge_++;
    if (want.past_edge) past_edge_++;
    int fraction = cfg.element_x_frac[cfg.channel_map[lane * 16 + pair.channel]];
    if (want.in_aperture && (fraction == -32 || fraction == 31)) extreme_element_++;
    if (want.in_aperture && std::abs(geom.center_x_frac) == 32) extreme_center_++;
  }

  bool check_coverage() {
    std::printf("coverage: entered %ld, dead in aperture %ld, directivity cut %ld, "
                "tapered hann %ld tukey %ld, in aperture rect %ld hann %ld tukey %ld reserved %ld\n",
                entered_, dead_in_aperture_, directivity_cut_, tapered_[kHann], tapered_[kTukey],
                in_aperture_[kRect], in_aperture_[kHann], in_aperture_[kTukey], in_aperture_[kWindowReserved]);
    std::printf("coverage: %ld centres moved to an edge, %ld pairs on the lateral edge, %ld one step past it, "
                "%ld in aperture with an element fraction of -32 or 31, %ld with a centre fraction of +-32\n",
                edges_forced_, on_edge_, past_edge_, extreme_element_, extreme_center_);
    const std::string& test = options_.test;
    if (entered_ == 0) return fail_now("no element entered the aperture mid-line");
    if ((test == "random" || test == "edge") && (on_edge_ == 0 || past_edge_ == 0)) {
      return fail_now("no pair on the lateral edge of the aperture or one step past it");
    }
    if (test != "wide" && extreme_element_ == 0) {
      return fail_now("no element with an extreme fraction inside the aperture");
    }
    if (test == "random" && extreme_center_ == 0) {
      return fail_now("no centre fraction of +-32 with a pair inside the aperture");
    }
    if (dead_in_aperture_ == 0) return fail_now("no dead element inside the aperture");
    if ((test == "curved" || test == "random") && directivity_cut_ == 0) {
      return fail_now("directivity never excluded an element");
    }
    if (test == "random" && (in_aperture_[kRect] == 0 || tapered_[kHann] == 0 || tapered_[kTukey] == 0 ||
                             in_aperture_[kWindowReserved] == 0)) {
      return fail_now("not every window was exercised");
    }
    if (checked_ == 0) return fail_now("no pair checked");
    return true;
  }

  Options options_;
  std::mt19937_64 rng_;
  long checked_ = 0;
  std::map<long, std::vector<Expected>> expected_;
  long entered_ = 0;
  long dead_in_aperture_ = 0;
  long directivity_cut_ = 0;
  long tapered_[4] = {};
  long on_edge_ = 0;
  long past_edge_ = 0;
  long edges_forced_ = 0;
  long extreme_element_ = 0;
  long extreme_center_ = 0;
  long in_aperture_[4] = {};
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  unit_bench::TestArgs args =
      unit_bench::read_test_args(Verilated::threadContextp(), "apod", "random");
  Options options;
  options.test = args.test;
  options.seed = args.seed;
  const std::string& name = args.name;
  std::printf("%s: seed %llu\n", name.c_str(), static_cast<unsigned long long>(options.seed));
  Harness harness(options);
  bool ok = harness.run();
  return unit_bench::report_verdict(name, ok, harness.reason());
}
