// Post filter unit test

#include <algorithm>
#include <climits>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_post.h"
#include "verilated.h"

#include "../common/unit_bench.h"

namespace {

constexpr int kIdle = 0;
constexpr int kData = 1;
constexpr int kAbort = 2;
constexpr int kOutSample = 1;
constexpr int kOutAbort = 2;
constexpr int kOutEnd = 3;
constexpr int kRound = 64;
constexpr int kSlot = 16;
constexpr uint64_t kWatchdog = 4000000;
// Cycles run after the first mismatch, so that the bound checkers can report the same fault
constexpr uint64_t kDrainCycles = 256;
constexpr int kUnityGain = 256;
constexpr int kMaxGain = 65535;
constexpr int kDataFrac = 12;
constexpr int kCutShift = 16 - kDataFrac;
constexpr int kGainShift = kDataFrac + 8;
constexpr int kWideFrac = 16;
constexpr int64_t kWideMax = int64_t{32767} << kWideFrac;
constexpr int64_t kWideMin = -(int64_t{32768} << kWideFrac);
// Filter values reachable from a 32-bit input at decimation 1, with a margin for the rounding
constexpr int64_t kFilterReach = (int64_t{1} << 27) - 2;
constexpr int64_t kDataLimit = int64_t{1} << 29;
constexpr int32_t kInputMax = INT32_MAX;
constexpr int32_t kInputMin = INT32_MIN;
constexpr int kCentreOutput = 40;
constexpr double kAccuracyRms = 3000.0;
constexpr double kAccuracyTarget = 73.0;

struct Line {
  int decim = 0;
  int gain = kUnityGain;
  int depth = 1;   // programmed depth
  int inputs = 1;  // input samples per beam, the depth and the filter delay
  int beams = 1;
  bool wide = false;
  int abort_at = -1;  // interleaved token index replaced by the abort token
  std::vector<std::vector<int32_t>> xi, xq;
};

struct Token {
  int kind = 0;
  int beam = 0;
  int first = 0;
  int last = 0;
  int wide = 0;
  int64_t i = 0;
  int64_t q = 0;
  int sat = 0;
  int source = 0;  // interleaved input token that produces it
};

struct InputEvent {
  bool fire = false;
  const Line* line = nullptr;
  int kind = kIdle;
  int beam = 0;
  int first = 0;
  int last = 0;
  int32_t i = 0;
  int32_t q = 0;
};

std::string g_test = "post";

[[noreturn]] void fail(const std::string& why) {
  std::printf("FAIL %s: %s\n", g_test.c_str(), why.c_str());
  std::fflush(stdout);
  std::exit(1);
}

// Reference model written from the post filter specification
class PostModel {
 public:
  void set_coefficients(const std::vector<int64_t>& coeff, int frac) {
    coeff_ = coeff;
    frac_ = frac;
  }

  static int64_t floor_shift(int64_t value, int shift) {
    // Arithmetic shift of a signed value is floor division by a power of two
    return value >> shift;
  }

  int centre() const { return static_cast<int>(coeff_.size() - 1) / 2; }

  // Input of each beam that completes output 0 of the last stage, at every decimation
  int first_output(int decim) const {
    const int c = centre();
    const int start[4] = {0, c, 3 * c + 1, 7 * c + 3};
    return start[decim];
  }

  static int64_t clamp(int64_t value, int64_t lo, int64_t hi) {
    return value < lo ? lo : (value > hi ? hi : value);
  }

  std::vector<int64_t> stage(const std::vector<int64_t>& u) const {
    std::vector<int64_t> v;
    const int taps = static_cast<int>(coeff_.size());
    const int64_t c = centre();
    for (int64_t i = 0; 2 * i + c < static_cast<int64_t>(u.size()); i++) {
      int64_t acc = 0;
      for (int k = 0; k < taps; k++) {
        const int64_t n = 2 * i + c - k;
        if (n >= 0) acc += coeff_[k] * u[n];
      }
      const int64_t rounded = floor_shift(acc + (int64_t{1} << (frac_ - 1)), frac_);
      // The filter has no clamp, so a value outside the data width is a model or spec error
      if (rounded >= kDataLimit || rounded < -kDataLimit) fail("filter value outside 30 bits");
      if (rounded > peak_) peak_ = rounded;
      if (-rounded > peak_) peak_ = -rounded;
      v.push_back(rounded);
    }
    return v;
  }

  std::vector<int64_t> filter(const std::vector<int32_t>& x, int decim) const {
    std::vector<int64_t> y;
    for (int32_t value : x) y.push_back(floor_shift(int64_t{value} + (int64_t{1} << (kCutShift - 1)), kCutShift));
    for (int s = 0; s < decim; s++) y = stage(y);
    return y;
  }

  int64_t peak() const { return peak_; }

  // Same cascade in double precision, in output LSB before the gain
  std::vector<double> filter_double(const std::vector<int32_t>& x, int decim) const {
    std::vector<double> u;
    for (int32_t value : x) u.push_back(value / 65536.0);
    const int64_t c = centre();
    for (int s = 0; s < decim; s++) {
      std::vector<double> v;
      for (int64_t i = 0; 2 * i + c < static_cast<int64_t>(u.size()); i++) {
        double acc = 0.0;
        for (size_t k = 0; k < coeff_.size(); k++) {
          const int64_t n = 2 * i + c - static_cast<int64_t>(k);
          if (n >= 0) acc += static_cast<double>(coeff_[k]) * u[static_cast<size_t>(n)];
        }
        v.push_back(acc / static_cast<double>(int64_t{1} << frac_));
      }
      u = v;
    }
    return u;
  }

  // Round half away from zero to the format's LSB and clamp to -32768 and 32767 output LSB
  static int64_t rounded(int64_t p, bool wide) {
    const int shift = wide ? kGainShift - kWideFrac : kGainShift;
    const int64_t half = int64_t{1} << (shift - 1);
    return p >= 0 ? (p + half) >> shift : -((-p + half) >> shift);
  }

  static int64_t gain(int64_t y, int g, bool wide, int* saturated) {
    const int64_t r = rounded(y * g, wide);
    const int64_t lo = wide ? kWideMin : -32768;
    const int64_t hi = wide ? kWideMax : 32767;
    if (r > hi || r < lo) *saturated = 1;
    return clamp(r, lo, hi);
  }

  // Output tokens of one line, in the order they leave the unit
  std::vector<Token> expect(const Line& line) const {
    std::vector<Token> out;
    const int outputs = line.depth >> line.decim;
    const int start = first_output(line.decim);
    const int spacing = 1 << line.decim;
    std::vector<std::vector<int64_t>> yi, yq;
    for (int b = 0; b < line.beams; b++) {
      yi.push_back(filter(line.xi[b], line.decim));
      yq.push_back(filter(line.xq[b], line.decim));
    }
    const int total = line.inputs * line.beams;
    for (int t = 0; t < total; t++) {
      if (line.abort_at >= 0 && t >= line.abort_at) break;
      const int j = t / line.beams;
      const int b = t % line.beams;
      if (j >= start && (j - start) % spacing == 0) {
        const int m = (j - start) / spacing;
        if (m < outputs) {
          Token tok;
          tok.kind = kOutSample;
          tok.beam = b;
          tok.first = m == 0;
          tok.last = m == outputs - 1;
          tok.wide = line.wide;
          tok.i = gain(yi[b][m], line.gain, line.wide, &tok.sat);
          tok.q = gain(yq[b][m], line.gain, line.wide, &tok.sat);
          tok.source = t;
          out.push_back(tok);
        }
      }
    }
    if (line.abort_at >= 0) {
      Token tok;
      tok.kind = kOutAbort;
      tok.wide = line.wide;
      tok.source = line.abort_at;
      out.push_back(tok);
    } else if (outputs == 0) {
      Token tok;
      tok.kind = kOutEnd;
      tok.wide = line.wide;
      tok.beam = line.beams - 1;
      tok.last = 1;
      tok.source = total - 1;
      out.push_back(tok);
    }
    return out;
  }

 private:
  std::vector<int64_t> coeff_;
  int frac_ = 15;
  mutable int64_t peak_ = 0;
};

class Stimulus {
 public:
  explicit Stimulus(uint32_t seed) : rng_(seed) {}

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  // Spread gains evenly in decibels over the whole register range
  int log_gain() {
    const double exponent = std::uniform_real_distribution<double>(0.0, 16.0)(rng_);
    return static_cast<int>(std::clamp<long>(std::lround(std::exp2(exponent)), 1, kMaxGain));
  }

  // Input amplitude that drives the output a little past full scale at this gain
  static int32_t amplitude_for(int gain) {
    const double amplitude = 36000.0 * kUnityGain / gain * 65536.0;
    return static_cast<int32_t>(std::min<double>(amplitude, kInputMax));
  }

  void fill_full_range(Line* line) {
    std::uniform_int_distribution<int32_t> any(kInputMin, kInputMax);
    line->xi.assign(line->beams, {});
    line->xq.assign(line->beams, {});
    for (int b = 0; b < line->beams; b++) {
      for (int n = 0; n < line->inputs; n++) {
        line->xi[b].push_back(any(rng_));
        line->xq[b].push_back(any(rng_));
      }
    }
  }

  void fill_random(Line* line, int amplitude) {
    line->xi.assign(line->beams, {});
    line->xq.assign(line->beams, {});
    for (int b = 0; b < line->beams; b++) {
      for (int n = 0; n < line->inputs; n++) {
        line->xi[b].push_back(uniform(-amplitude, amplitude));
        line->xq[b].push_back(uniform(-amplitude, amplitude));
      }
    }
  }

  void fill_zero(Line* line) {
    line->xi.assign(line->beams, std::vector<int32_t>(line->inputs, 0));
    line->xq.assign(line->beams, std::vector<int32_t>(line->inputs, 0));
  }

 private:
  std::mt19937 rng_;
};

// Lay the lines out on the round schedule: one token per beam per round
uint64_t schedule(const std::vector<Line>& lines, Stimulus* stim,
                  std::map<uint64_t, InputEvent>* fires, std::map<uint64_t, InputEvent>* tokens,
                  std::vector<std::vector<uint64_t>>* token_cycles) {
  uint64_t last_token = 40;
  uint64_t prev_last_token = 0;
  for (const Line& line : lines) {
    // Fire while the previous line may still be in flight, as the sequencer can
    uint64_t fire = last_token > 48 ? last_token - static_cast<uint64_t>(stim->uniform(0, 48))
                                    : last_token + 1;
    if (fire <= prev_last_token + 4) fire = prev_last_token + 5;
    while (fires->count(fire) != 0) fire++;
    InputEvent fe;
    fe.fire = true;
    fe.line = &line;
    (*fires)[fire] = fe;

    uint64_t start = fire + static_cast<uint64_t>(kRound * stim->uniform(1, 3));
    if (start < last_token + kRound) start = last_token + kRound;
    start = (start + kRound - 1) / kRound * kRound;

    const int total = line.inputs * line.beams;
    uint64_t cycle = start;
    token_cycles->emplace_back();
    for (int t = 0; t < total; t++) {
      const int j = t / line.beams;
      const int b = t % line.beams;
      InputEvent te;
      if (line.abort_at >= 0 && t == line.abort_at) {
        // An abort can follow the previous sample by as little as one cycle
        if (t > 0) cycle += static_cast<uint64_t>(stim->uniform(1, kSlot));
        token_cycles->back().push_back(cycle);
        te.kind = kAbort;
        (*tokens)[cycle] = te;
        break;
      }
      cycle = start + static_cast<uint64_t>(kRound * j + kSlot * b);
      token_cycles->back().push_back(cycle);
      te.kind = kData;
      te.beam = b;
      te.first = j == 0;
      te.last = j == line.inputs - 1;
      te.i = line.xi[b][j];
      te.q = line.xq[b][j];
      (*tokens)[cycle] = te;
    }
    prev_last_token = last_token;
    last_token = cycle;
  }
  return last_token;
}

// Input that drives cascade output `target` to its positive limit, from the impulse response
std::vector<int32_t> worst_case(const PostModel& model, int decim, int inputs, int target) {
  const int spacing = 1 << decim;
  const int reach = 16 * model.centre() * spacing;
  const int place = 2 * reach;
  std::map<int, int64_t> response;
  for (int phase = 0; phase < spacing; phase++) {
    std::vector<int32_t> impulse(static_cast<size_t>(4 * reach), 0);
    impulse[static_cast<size_t>(place + phase)] = 1 << 28;
    const std::vector<int64_t> y = model.filter(impulse, decim);
    for (size_t m = 0; m < y.size(); m++) {
      const int offset = spacing * static_cast<int>(m) - place - phase;
      if (y[m] != 0) response[offset] = y[m];
    }
  }
  std::vector<int32_t> x(static_cast<size_t>(inputs), 0);
  for (int n = 0; n < inputs; n++) {
    auto found = response.find(spacing * target - n);
    if (found == response.end()) continue;
    x[static_cast<size_t>(n)] = found->second < 0 ? kInputMin : kInputMax;
  }
  return x;
}

// Gain and filter value whose product lies in [lo, hi], at the largest gain that reaches it
bool solve_product(int64_t lo, int64_t hi, int* gain, int64_t* y) {
  for (int g = kMaxGain; g >= 1; g--) {
    const int64_t q = lo >= 0 ? (lo + g - 1) / g : -((-lo) / g);
    if (q * g <= hi && q <= kFilterReach && q >= -kFilterReach) {
      *gain = g;
      *y = q;
      return true;
    }
  }
  return false;
}

// Product range that rounds to `target` in a format, or only its tie when `tie` is set
struct ClampCase {
  const char* name;
  bool wide;
  int64_t target;
  bool tie;
};

void product_range(const ClampCase& c, int64_t* lo, int64_t* hi) {
  const int shift = c.wide ? kGainShift - kWideFrac : kGainShift;
  const int64_t unit = int64_t{1} << shift;
  const int64_t half = unit / 2;
  const int64_t magnitude = c.target < 0 ? -c.target : c.target;
  // Half away from zero: the tie below the magnitude rounds up to it
  const int64_t low = magnitude * unit - half;
  const int64_t high = magnitude * unit + half - 1;
  if (c.tie) {
    *lo = c.target < 0 ? -low : low;
    *hi = *lo;
  } else if (c.target < 0) {
    *lo = -high;
    *hi = -(low + 1);
  } else {
    *lo = low + 1;
    *hi = high;
  }
}

std::vector<Line> build_lines(const std::string& test, Stimulus* stim, const PostModel& model) {
  std::vector<Line> lines;
  auto add_line = [&](int decim, int gain, int depth, int beams) -> Line& {
    Line line;
    line.decim = decim;
    line.gain = gain;
    line.depth = depth;
    line.inputs = depth + model.centre() * ((1 << decim) - 1);
    line.beams = beams;
    lines.push_back(line);
    return lines.back();
  };

  if (test == "clamp_limits") {
    // Products at and just past each format's limits, their ties, ties in mid range, and the
    // bands that only the wide format clamps
    const int64_t tie_16 = stim->uniform(1, 30000);

    // Draw the mid-range wide tie again until some gain divides its product exactly
    int64_t tie_wide = 0;
    for (int attempt = 0; attempt < 1000 && tie_wide == 0; attempt++) {
      const int64_t target = int64_t{stim->uniform(1, 30000)} << kWideFrac | stim->uniform(0, 65535);
      int64_t lo = 0, hi = 0, y = 0;
      int gain = 0;
      product_range({"", true, target, true}, &lo, &hi);
      if (solve_product(lo, hi, &gain, &y)) tie_wide = target;
    }
    const ClampCase cases[] = {
        {"16-bit top", false, 32767, false},
        {"16-bit top, tie", false, 32767, true},
        {"16-bit past the top, tie", false, 32768, true},
        {"16-bit past the top", false, 32768, false},
        {"16-bit bottom", false, -32768, false},
        {"16-bit bottom, tie", false, -32768, true},
        {"16-bit past the bottom, tie", false, -32769, true},
        {"16-bit past the bottom", false, -32769, false},
        {"16-bit tie", false, tie_16, true},
        {"16-bit negative tie", false, -tie_16, true},
        {"wide top", true, kWideMax, false},
        {"wide top, tie", true, kWideMax, true},
        {"wide past the top, tie", true, kWideMax + 1, true},
        {"wide past the top", true, kWideMax + 1, false},
        {"wide bottom", true, kWideMin, false},
        {"wide bottom, tie", true, kWideMin, true},
        {"wide past the bottom, tie", true, kWideMin - 1, true},
        {"wide past the bottom", true, kWideMin - 1, false},
        {"wide tie", true, tie_wide, true},
        {"wide negative tie", true, -tie_wide, true},
        {"wide band above the top", true, kWideMax + (1 << 14), false},
        {"wide band below the bottom", true, kWideMin - (1 << 14), false},
    };
    for (const ClampCase& c : cases) {
      int64_t lo = 0, hi = 0, y = 0;
      int gain = 0;
      product_range(c, &lo, &hi);
      if (!solve_product(lo, hi, &gain, &y)) fail(std::string("no gain reaches the case ") + c.name);
      const int64_t r = PostModel::rounded(y * gain, c.wide);
      if (r != c.target) fail(std::string("stimulus of ") + c.name + " misses its target");
      std::printf("tb_post: %s: gain %d, filter value %lld, product %lld\n", c.name, gain,
                  static_cast<long long>(y), static_cast<long long>(y * gain));

      // Each case in both formats, the value on I and its neighbours on the other samples
      for (bool wide : {c.wide, !c.wide}) {
        Line& line = add_line(0, gain, 4, 2);
        line.wide = wide;
        stim->fill_zero(&line);
        const int64_t values[4][4] = {{y, -y, y - 1, y + 1}, {y + 1, -y - 1, y, -y},
                                      {y - 1, -y + 1, -y, y}, {-y, y, y + 2, y - 2}};
        for (int n = 0; n < 4; n++) {
          for (int b = 0; b < 2; b++) {
            const int64_t vi = std::clamp(values[n][2 * b], -kFilterReach, kFilterReach);
            const int64_t vq = std::clamp(values[n][2 * b + 1], -kFilterReach, kFilterReach);
            line.xi[b][n] = static_cast<int32_t>(vi * 16);
            line.xq[b][n] = static_cast<int32_t>(vq * 16);
          }
        }
      }
    }
  } else if (test.rfind("impulse", 0) == 0) {
    const int decim = test.back() - '0';
    for (int beams = 1; beams <= 4; beams++) {
      Line& line = add_line(decim, kUnityGain, 96, beams);
      stim->fill_zero(&line);
      for (int b = 0; b < beams; b++) {
        line.xi[b][3 + 5 * b] = 1000 << 16;
        line.xq[b][11 + 3 * b] = -(700 << 16);
      }
    }
  } else if (test.rfind("centre", 0) == 0) {
    // Impulses on the last beam: I on input D m, Q on input 0 and halfway between two outputs
    const int decim = test.back() - '0';
    for (int beams = 1; beams <= 4; beams++) {
      Line& line = add_line(decim, kUnityGain, 64 << decim, beams);
      stim->fill_zero(&line);
      line.xi[beams - 1][kCentreOutput << decim] = 8000 << 16;
      line.xq[beams - 1][0] = 8000 << 16;
      if (decim > 0) line.xq[beams - 1][(kCentreOutput << decim) + (1 << (decim - 1))] = 8000 << 16;
    }
  } else if (test.rfind("accuracy", 0) == 0) {
    // Band-limited noise at an output level of about kAccuracyRms LSB, unity gain
    const int decim = test.back() - '0';
    Line& line = add_line(decim, kUnityGain, 1024, 4);
    line.xi.assign(4, {});
    line.xq.assign(4, {});
    const double band = 0.3 / (1 << decim);
    for (int b = 0; b < 4; b++) {
      std::vector<double> re(line.inputs, 0.0), im(line.inputs, 0.0);
      for (int tone = 0; tone < 40; tone++) {
        const double f = band * (2.0 * stim->uniform(0, 10000) / 10000.0 - 1.0);
        const double phase_re = 2.0 * M_PI * stim->uniform(0, 10000) / 10000.0;
        const double phase_im = 2.0 * M_PI * stim->uniform(0, 10000) / 10000.0;
        for (int n = 0; n < line.inputs; n++) {
          re[n] += std::cos(2.0 * M_PI * f * n + phase_re);
          im[n] += std::cos(2.0 * M_PI * f * n + phase_im);
        }
      }
      const double scale = kAccuracyRms / std::sqrt(40.0 / 2.0) * 65536.0;
      for (int n = 0; n < line.inputs; n++) {
        line.xi[b].push_back(static_cast<int32_t>(std::lround(re[n] * scale)));
        line.xq[b].push_back(static_cast<int32_t>(std::lround(im[n] * scale)));
      }
    }
  } else if (test == "longest") {
    // The deepest line at each decimation, whose run ends on input 4,094
    for (int decim = 0; decim < 4; decim++) {
      const int depth = 4095 - model.centre() * ((1 << decim) - 1);
      Line& line = add_line(decim, kUnityGain, depth, 2);
      stim->fill_random(&line, 20000 << 16);
    }
  } else if (test.rfind("random", 0) == 0) {
    const int decim = test.back() - '0';
    for (int k = 0; k < 6; k++) {
      const int gain = stim->log_gain();
      Line& line = add_line(decim, gain, stim->uniform(1, 120), stim->uniform(1, 4));
      stim->fill_random(&line, Stimulus::amplitude_for(gain));
    }
  } else if (test == "gain_saturation") {
    for (int k = 0; k < 8; k++) {
      Line& line = add_line(k % 4, stim->uniform(kUnityGain, kMaxGain), stim->uniform(16, 64),
                            stim->uniform(1, 4));
      stim->fill_random(&line, 32767 << 16);
    }
    // Exact halves after gain 0.5 and 0.25, both signs
    Line& tie = add_line(0, kUnityGain / 2, 64, 2);
    stim->fill_zero(&tie);
    for (int b = 0; b < 2; b++) {
      for (int n = 0; n < 64; n++) {
        const int32_t u = (stim->uniform(-100, 100) * 256 + 128) * (n % 2 ? 1 : -1);
        tie.xi[b][n] = u * 512;
        tie.xq[b][n] = (u + stim->uniform(0, 255)) * 512 + stim->uniform(0, 511);
      }
    }
    Line& quarter = add_line(1, kUnityGain / 4, 64, 1);
    stim->fill_random(&quarter, 4000 << 16);
  } else if (test == "gain_range") {
    // Fixed gains at the ends and around unity, then gains spread in decibels
    const int fixed[] = {1, 2, 3, 127, 255, 256, 257, 4095, 4096, 32768, 65534, kMaxGain};
    int k = 0;
    for (int gain : fixed) {
      Line& line = add_line(k % 4, gain, stim->uniform(24, 64), stim->uniform(1, 4));
      stim->fill_random(&line, Stimulus::amplitude_for(gain));
      k++;
    }
    for (int j = 0; j < 12; j++, k++) {
      const int gain = stim->log_gain();
      Line& line = add_line(k % 4, gain, stim->uniform(24, 64), stim->uniform(1, 4));
      stim->fill_random(&line, Stimulus::amplitude_for(gain));
    }
    // Exact halves at the smallest gain, where one output LSB is 2^24 input LSB
    Line& tie = add_line(0, 1, 64, 2);
    stim->fill_zero(&tie);
    for (int b = 0; b < 2; b++) {
      for (int n = 0; n < 64; n++) {
        const int32_t whole = stim->uniform(-120, 119);
        tie.xi[b][n] = whole * (1 << 24) + (1 << 23);
        tie.xq[b][n] = whole * (1 << 24) + (1 << 23) + (n % 2 ? 16 : -16);
      }
    }
  } else if (test == "extremes") {
    // Full-scale inputs whose signs follow the cascade response, at both polarities
    const int gains[] = {1, 37, kUnityGain, kMaxGain};
    const int depths[] = {16, 64, 128, 256};
    for (int decim = 0; decim < 4; decim++) {
      const int depth = depths[decim];
      const int target = (depth >> decim) - 4;
      for (int gain : gains) {
        Line& line = add_line(decim, gain, depth, 2);
        const std::vector<int32_t> peak = worst_case(model, decim, line.inputs, target);
        stim->fill_full_range(&line);
        for (int n = 0; n < line.inputs; n++) {
          if (peak[n] == 0) continue;
          line.xi[0][n] = peak[n];
          line.xq[0][n] = peak[n] == kInputMax ? kInputMin : kInputMax;
          line.xi[1][n] = peak[n] == kInputMax ? kInputMin : kInputMax;
          line.xq[1][n] = peak[n];
        }
      }
    }
    // Constant extremes, where unity gain gives exactly -32768 and a rounded +32768
    for (int decim = 0; decim < 4; decim++) {
      for (int gain : {kUnityGain, kMaxGain, 1}) {
        Line& line = add_line(decim, gain, 64, 1);
        line.xi.assign(1, std::vector<int32_t>(line.inputs, kInputMax));
        line.xq.assign(1, std::vector<int32_t>(line.inputs, kInputMin));
      }
    }
  } else if (test == "leakage") {
    // A loud line, then a silent one that must come out silent
    for (int decim = 0; decim < 4; decim++) {
      Line& loud = add_line(decim, kUnityGain, 80, 4);
      stim->fill_random(&loud, 30000 << 16);
      Line& quiet = add_line(decim, kMaxGain, 80, 4);
      stim->fill_zero(&quiet);
      Line& small = add_line(decim, kUnityGain, 40, 4);
      stim->fill_random(&small, 10 << 16);
    }
  } else if (test == "abort") {
    for (int k = 0; k < 12; k++) {
      Line& line = add_line(k % 4, stim->uniform(kUnityGain / 4, 4 * kUnityGain),
                            stim->uniform(20, 60), stim->uniform(1, 4));
      stim->fill_random(&line, 20000 << 16);
      const int total = line.inputs * line.beams;
      const int where = k % 3;
      line.abort_at = where == 0 ? 0 : (where == 1 ? stim->uniform(1, total - 2) : total - 1);
      Line& next = add_line(k % 4, kUnityGain, stim->uniform(10, 40), stim->uniform(1, 4));
      stim->fill_random(&next, 20000 << 16);
    }
  } else if (test == "short_lines") {
    // Depths below the decimation give lines with no output samples
    for (int k = 0; k < 24; k++) {
      Line& line = add_line(k % 4, kUnityGain, stim->uniform(1, 12), stim->uniform(1, 4));
      stim->fill_random(&line, 20000 << 16);
      if (k % 5 == 4) line.abort_at = stim->uniform(0, line.inputs * line.beams - 1);
    }
  } else if (test == "mixed") {
    for (int k = 0; k < 30; k++) {
      const int gain = stim->log_gain();
      Line& line = add_line(stim->uniform(0, 3), gain, stim->uniform(1, 150), stim->uniform(1, 4));
      if (stim->uniform(0, 5) == 0) {
        stim->fill_full_range(&line);
      } else {
        stim->fill_random(&line, stim->uniform(1, Stimulus::amplitude_for(gain) >> 16) << 16);
      }
      if (stim->uniform(0, 4) == 0) line.abort_at = stim->uniform(0, line.inputs * line.beams - 1);
    }
  } else {
    fail("unknown test " + test);
  }
  return lines;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  g_test = unit_bench::plusarg(Verilated::threadContextp(), "test", "mixed");
  const int seed = unit_bench::plusarg_int(Verilated::threadContextp(), "seed", 1);
  std::printf("tb_post: test %s seed %d\n", g_test.c_str(), seed);

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_post>(context.get());

  // Read the HB2 table the unit is built with
  top->clk = 0;
  top->rst_n = 0;
  top->eval();
  std::vector<int64_t> coeff;
  for (int k = 0; k < top->hb2_taps; k++) {
    coeff.push_back(static_cast<int32_t>(top->hb2_coeff[k]));
  }
  PostModel model;
  model.set_coefficients(coeff, top->hb2_frac);
  std::printf("tb_post: HB2 has %zu taps, %d fraction bits\n", coeff.size(), top->hb2_frac);

  Stimulus stim(static_cast<uint32_t>(seed));
  std::vector<Line> lines = build_lines(g_test, &stim, model);

  // Give a share of the lines the wide format, drawn after the lines so that they stay the same
  const int wide_percent = unit_bench::plusarg_int(Verilated::threadContextp(), "wide", 0);
  std::mt19937 format_rng(static_cast<uint32_t>(seed) ^ 0x5BD1E995u);
  if (wide_percent > 0) {
    for (Line& line : lines) line.wide = static_cast<int>(format_rng() % 100) < wide_percent;
  }
  const bool toggle_format = wide_percent > 0 || g_test == "clamp_limits";
  int wide_lines = 0;
  for (const Line& line : lines) wide_lines += line.wide;
  std::printf("tb_post: %d of %zu lines in the wide format\n", wide_lines, lines.size());
  std::map<uint64_t, InputEvent> fires;
  std::map<uint64_t, InputEvent> tokens;
  std::vector<std::vector<uint64_t>> token_cycles;
  const uint64_t last_token = schedule(lines, &stim, &fires, &tokens, &token_cycles);

  // Expected tokens, each with the cycle of the input that produces it
  std::vector<Token> expected;
  std::vector<uint64_t> source_cycle;
  for (size_t k = 0; k < lines.size(); k++) {
    const std::vector<Token> part = model.expect(lines[k]);
    for (const Token& tok : part) {
      expected.push_back(tok);
      source_cycle.push_back(token_cycles[k][tok.source]);
    }
  }
  const uint64_t latency = static_cast<uint64_t>((coeff.size() + 1) / 4 + 1 + 12);
  std::printf("tb_post: %zu lines, %zu expected output tokens\n", lines.size(), expected.size());

  size_t received = 0;
  int saturations = 0;
  int wide_saturations = 0;
  std::vector<std::vector<int>> centre_i(4), centre_q(4);
  uint64_t end = last_token + 200;
  std::string mismatch;
  auto stop_soon = [&](uint64_t cycle, const std::string& why) {
    std::printf("tb_post: cycle %llu: %s; running %llu more cycles for the checkers\n",
                static_cast<unsigned long long>(cycle), why.c_str(), static_cast<unsigned long long>(kDrainCycles));
    mismatch = why;
    end = cycle + kDrainCycles;
  };
  for (uint64_t cycle = 0; cycle < end; cycle++) {
    if (cycle > kWatchdog) fail("watchdog expired");
    top->rst_n = cycle >= 4;
    top->fire = 0;
    top->in_kind = kIdle;
    top->in_first = 0;
    top->in_last = 0;
    // POST.WIDE counts only at the fire, so it moves at random in between
    if (toggle_format) top->wide = format_rng() & 1;
    auto fire = fires.find(cycle);
    if (fire != fires.end()) {
      top->fire = 1;
      top->wide = fire->second.line->wide;
      top->decim_log2 = fire->second.line->decim;
      top->out_gain = fire->second.line->gain;
      top->depth = fire->second.line->depth;
      top->beam_count_m1 = fire->second.line->beams - 1;
    }
    auto token = tokens.find(cycle);
    if (token != tokens.end()) {
      top->in_kind = token->second.kind;
      top->in_beam = token->second.beam;
      top->in_first = token->second.first;
      top->in_last = token->second.last;
      top->in_i = static_cast<uint32_t>(token->second.i);
      top->in_q = static_cast<uint32_t>(token->second.q);
    }
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();

    // Compare every output token in order, up to the first mismatch
    if (!mismatch.empty()) continue;
    if (top->out_kind != 0) {
      if (received >= expected.size()) {
        stop_soon(cycle, "unexpected extra output token");
        continue;
      }
      const Token& want = expected[received];
      Token got;
      got.kind = top->out_kind;
      got.beam = top->out_beam;
      got.first = top->out_first;
      got.last = top->out_last;
      got.wide = top->out_wide;
      got.i = static_cast<int32_t>(top->out_i);
      got.q = static_cast<int32_t>(top->out_q);
      got.sat = top->saturated;
      bool match = got.kind == want.kind && got.wide == want.wide;
      if (want.kind == kOutSample) {
        match = match && got.beam == want.beam && got.first == want.first &&
                got.last == want.last && got.i == want.i && got.q == want.q &&
                got.sat == want.sat;
      } else if (want.kind == kOutEnd) {
        match = match && got.beam == want.beam && got.last == 1;
      }
      if (!match) {
        char text[320];
        std::snprintf(text, sizeof(text),
                      "token %zu: got kind %d wide %d beam %d first %d last %d i %lld q %lld sat %d, "
                      "want kind %d wide %d beam %d first %d last %d i %lld q %lld sat %d",
                      received, got.kind, got.wide, got.beam, got.first, got.last, static_cast<long long>(got.i),
                      static_cast<long long>(got.q), got.sat, want.kind, want.wide, want.beam, want.first,
                      want.last, static_cast<long long>(want.i), static_cast<long long>(want.q), want.sat);
        stop_soon(cycle, text);
        continue;
      }
      // The output register is loaded at this edge and is seen from the next cycle
      const uint64_t seen = cycle + 1;
      if (seen - source_cycle[received] != latency) {
        stop_soon(cycle, "token " + std::to_string(received) + " latency " +
                             std::to_string(seen - source_cycle[received]) + ", want " + std::to_string(latency));
        continue;
      }
      saturations += got.sat;
      wide_saturations += got.sat && got.wide;
      if (got.kind == kOutSample && got.beam < 4) {
        centre_i[got.beam].push_back(static_cast<int>(got.i));
        centre_q[got.beam].push_back(static_cast<int>(got.q));
      }
      received++;
      if (received % 200 == 0) std::printf("tb_post: %zu tokens checked\n", received);
    } else if (top->saturated) {
      stop_soon(cycle, "saturation pulse without a sample");
    }
  }
  top->final();

  if (!mismatch.empty()) fail(mismatch);

  if (received != expected.size()) {
    fail("received " + std::to_string(received) + " of " + std::to_string(expected.size()) +
         " tokens");
  }
  if (g_test == "gain_saturation" && saturations == 0) fail("no saturation was exercised");
  if ((g_test == "gain_saturation" || g_test == "clamp_limits") && wide_percent >= 100 && wide_saturations == 0)
    fail("no wide saturation was exercised");
  if (g_test == "clamp_limits" && (wide_saturations == 0 || saturations == wide_saturations))
    fail("the limits were not exercised in both formats");
  if (g_test.rfind("accuracy", 0) == 0) {
    // Output against the double-precision cascade, skipping the outputs that see the line start
    const Line& line = lines.front();
    const int skip = 16;
    double signal = 0.0;
    double error = 0.0;
    for (int b = 0; b < line.beams; b++) {
      const std::vector<double> ri = model.filter_double(line.xi[b], line.decim);
      const std::vector<double> rq = model.filter_double(line.xq[b], line.decim);
      const size_t outputs = static_cast<size_t>(line.depth >> line.decim);
      if (centre_i[b].size() != outputs) fail("accuracy line lost outputs");
      for (size_t m = skip; m < outputs; m++) {
        const double gain = line.gain / 256.0;
        signal += ri[m] * ri[m] * gain * gain + rq[m] * rq[m] * gain * gain;
        error += std::pow(centre_i[b][m] - ri[m] * gain, 2) + std::pow(centre_q[b][m] - rq[m] * gain, 2);
      }
    }
    const double snr = 10.0 * std::log10(signal / std::max(error, 1e-30));
    std::printf("tb_post: output rms %.0f LSB, SNR against the double-precision filter %.1f dB, target %.0f dB\n",
                std::sqrt(signal / (2.0 * line.beams * ((line.depth >> line.decim) - skip))), snr, kAccuracyTarget);
    if (snr < kAccuracyTarget) fail("post filter SNR " + std::to_string(snr) + " dB below target");
  }
  if (g_test.rfind("centre", 0) == 0) {
    // The last beam of every line carries the impulses; its outputs arrive one line after the other
    const int outputs = 64;
    int lines_seen = 0;
    for (int b = 0; b < 4; b++) {
      for (size_t start = 0; start + outputs <= centre_i[b].size(); start += outputs) {
        const int* i_part = &centre_i[b][start];
        const int* q_part = &centre_q[b][start];
        if (i_part[kCentreOutput] == 0 && q_part[0] == 0) continue;
        int peak = 0;
        for (int m = 0; m < outputs; m++) {
          if (std::abs(i_part[m]) > std::abs(i_part[peak])) peak = m;
        }
        if (peak != kCentreOutput) fail("impulse on input D m shows its peak on output " + std::to_string(peak));
        for (int k = 1; k < 8; k++) {
          if (std::abs(i_part[kCentreOutput - k] - i_part[kCentreOutput + k]) > 1) {
            fail("response around output " + std::to_string(kCentreOutput) + " is not symmetric at offset " +
                 std::to_string(k));
          }
        }
        int q_peak = 0;
        for (int m = 0; m < kCentreOutput / 2; m++) {
          if (std::abs(q_part[m]) > std::abs(q_part[q_peak])) q_peak = m;
        }
        if (q_peak != 0) fail("impulse on input 0 shows its peak on output " + std::to_string(q_peak));
        // Halfway between outputs m and m + 1, the response must be mirrored about m + 1/2
        if (g_test.back() != '0') {
          if (q_part[kCentreOutput] == 0) fail("no response to the halfway impulse");
          for (int k = 0; k < 8; k++) {
            if (std::abs(q_part[kCentreOutput - k] - q_part[kCentreOutput + 1 + k]) > 1) {
              fail("halfway response is not mirrored at offset " + std::to_string(k));
            }
          }
          std::printf("tb_post: beam %d, halfway impulse gives %d and %d on outputs %d and %d\n", b,
                      q_part[kCentreOutput], q_part[kCentreOutput + 1], kCentreOutput, kCentreOutput + 1);
        }
        std::printf("tb_post: beam %d, impulse on input %d peaks on output %d (%d, neighbours %d and %d)\n", b,
                    kCentreOutput << (g_test.back() - '0'), peak, i_part[peak], i_part[peak - 1], i_part[peak + 1]);
        lines_seen++;
      }
    }
    if (lines_seen != 4) fail("centring checked on " + std::to_string(lines_seen) + " of 4 lines");
  }
  if (g_test == "extremes") {
    // The three-stage cascade can reach 1.63 times the input range, and the stimulus must get there
    const int64_t input_range = int64_t{1} << (31 - kCutShift);
    std::printf("tb_post: filter peak %.4f times the input range\n",
                static_cast<double>(model.peak()) / static_cast<double>(input_range));
    if (model.peak() * 10 < input_range * 16) fail("filter peak below 1.6 times the input range");
    if (saturations == 0) fail("no saturation was exercised");
  }
  std::printf("tb_post: %zu tokens matched, %d saturated, %d of them wide\n", received, saturations,
              wide_saturations);
  std::printf("PASS %s\n", g_test.c_str());
  return 0;
}
