// Demodulator unit test

#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_demod.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 8;
constexpr int kChannels = 16;
constexpr int kSmallChannels = 2;
constexpr int kElements = 128;
constexpr int kSampleW = 14;
constexpr int kGainW = 12;
constexpr double kRfRate = 37.5;
constexpr double kOutRate = kRfRate / 4;
constexpr double kPassEdge = 3.3;
constexpr double kRippleLimitDb = 0.05;
constexpr double kRejectionLimitDb = 70.0;
// Baseband magnitude of one image per unit of input tone amplitude at unity gain trim
constexpr double kBasebandGain = 2.0;

// Coefficients in units of 2^-15, from the specification
const int kHb1[11] = {283, 0, -1832, 0, 9743, 16384, 9743, 0, -1832, 0, 283};
const int kHb2[31] = {-14,  0, 58,   0, -163, 0,     376,   0,     -770, 0, 1501,
                      0,    -3093, 0, 10297, 16384, 10297, 0,     -3093, 0, 1501, 0,
                      -770, 0,     376, 0,  -163, 0,     58,    0,     -14};

std::string g_test = "random";
std::string g_name = "demod";
uint64_t g_seed = 1;

[[noreturn]] void fail(const std::string& reason) {
  std::printf("FAIL %s: %s\n", g_name.c_str(), reason.c_str());
  std::fflush(stdout);
  std::exit(1);
}

int64_t round_shift(int64_t value, int shift) {
  return (value + (int64_t(1) << (shift - 1))) >> shift;
}

int64_t clip(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : (value > high ? high : value);
}

int64_t clip_bits(int64_t value, int bits) {
  return clip(value, -(int64_t(1) << (bits - 1)), (int64_t(1) << (bits - 1)) - 1);
}

// NCO as the specification defines it
constexpr int64_t kNcoAmplitude = 131071;

struct Nco {
  int quarter[513];
  Nco() {
    for (int j = 0; j <= 512; ++j) {
      quarter[j] = int(std::lround(double(kNcoAmplitude) * std::sin(2.0 * M_PI * j / 2048.0)));
    }
  }
  int table(int index) const {
    int offset = index & 511;
    int magnitude = (index & 512) ? quarter[512 - offset] : quarter[offset];
    return (index & 1024) ? -magnitude : magnitude;
  }
  void lookup(uint32_t step, uint32_t frame, int& cosine, int& nsine) const {
    uint32_t phase = (step * frame) & 0xffff;
    int index = ((phase >> 5) + ((phase >> 4) & 1)) & 2047;
    int fine = int(phase & 31);
    if (fine >= 16) fine -= 32;
    int64_t sine = table(index);
    int64_t cos_coarse = table((index + 512) & 2047);
    int64_t slope = fine * 1608;
    cosine = int(clip(cos_coarse - round_shift(sine * slope, 24), -kNcoAmplitude, kNcoAmplitude));
    nsine = int(clip(-sine - round_shift(cos_coarse * slope, 24), -kNcoAmplitude, kNcoAmplitude));
  }
};

const Nco g_nco;

// One channel of the demodulator
struct ChannelModel {
  int64_t mean = 0;
  std::vector<int64_t> base[2];
  std::vector<int64_t> half[2];
  void clear() {
    mean = 0;
    for (int comp = 0; comp < 2; ++comp) {
      base[comp].clear();
      half[comp].clear();
    }
  }
  static int64_t at(const std::vector<int64_t>& history, int64_t index) {
    return index < 0 ? 0 : history[size_t(index)];
  }
  // Returns true with the baseband sample when the frame completes one
  bool step(int sample, int gain, int dc_shift, uint32_t step_value, uint32_t frame,
            int slot, int channel, int64_t& out_i, int64_t& out_q) {
    int64_t y = int64_t(sample) * 16 - round_shift(mean, 12);
    if (dc_shift == 0) {
      mean = 0;
    } else {
      mean = mean + ((int64_t(sample) * 65536 - mean) >> dc_shift);
    }
    int64_t z = clip_bits(round_shift(y * gain, 10), 19);
    int cosine, nsine;
    g_nco.lookup(step_value, frame, cosine, nsine);
    int64_t lo[2] = {cosine, nsine};
    int64_t k = int64_t(base[0].size());
    for (int comp = 0; comp < 2; ++comp) {
      base[comp].push_back(clip_bits(round_shift(z * lo[comp], 16), 20));
      half[comp].push_back(0);
    }
    if ((slot & 1) != (channel & 1)) return false;
    for (int comp = 0; comp < 2; ++comp) {
      const auto& v = base[comp];
      int64_t acc = at(v, k - 5) * 16384 + 16384;
      for (int p = 0; p < 3; ++p) acc += kHb1[2 * p] * (at(v, k - 2 * p) + at(v, k - 10 + 2 * p));
      half[comp][size_t(k)] = clip_bits(acc >> 15, 20);
    }
    if (slot != (channel & 3)) return false;
    int64_t out[2];
    for (int comp = 0; comp < 2; ++comp) {
      const auto& u = half[comp];
      int64_t acc = at(u, k - 30) * 16384 + 131072;
      for (int p = 0; p < 8; ++p) acc += kHb2[2 * p] * (at(u, k - 4 * p) + at(u, k - 60 + 4 * p));
      out[comp] = clip_bits(acc >> 18, 16);
    }
    out_i = out[0];
    out_q = out[1];
    return true;
  }
};

struct Write {
  uint64_t cycle;
  int channel;
  int index;
  int i;
  int q;
};

// Schedule, stimulus and reference for one demodulator instance
struct Bench {
  int lanes;
  int channels;
  std::vector<ChannelModel> model;
  std::vector<std::deque<Write>> expected;
  bool run = false;
  int cycle = 0;
  int round = 0;
  uint64_t checked = 0;
  Bench(int lanes_, int channels_)
      : lanes(lanes_), channels(channels_), model(lanes_ * channels_), expected(lanes_) {}
  int slot() const { return cycle / channels; }
  int channel() const { return cycle % channels; }
  int retime(int slot_value) const { return channels == 2 ? 2 + slot_value : 3 - slot_value; }
};

struct Tone {
  double freq;
  double amplitude;
  double phase;
};

class Harness {
 public:
  Harness() : rng_(g_seed), dut_(new Vtb_demod) {
    gains_.assign(kElements, 1024);
    tones_.assign(kLanes * kChannels, Tone{0, 0, 0});
    small_tones_.assign(kSmallChannels, Tone{0, 0, 0});
  }

  std::mt19937_64 rng_;
  std::unique_ptr<Vtb_demod> dut_;
  Bench full_{kLanes, kChannels};
  Bench small_{1, kSmallChannels};
  uint64_t now_ = 0;
  uint32_t step_ = 0;
  int dc_shift_ = 0;
  std::vector<int> gains_;
  std::vector<Tone> tones_;
  std::vector<Tone> small_tones_;
  bool random_samples_ = true;
  double valid_rate_ = 1.0;
  std::map<int, std::vector<std::complex<double>>> captured_;
  bool capture_ = false;
  int capture_from_round_ = 0;

  void reset() {
    dut_->rst_n = 0;
    dut_->clk = 0;
    apply_inputs_idle();
    dut_->eval();
    for (int k = 0; k < 4; ++k) tick();
    dut_->rst_n = 1;
    for (int k = 0; k < 4; ++k) tick();
  }

  void apply_inputs_idle() {
    dut_->sched_run = 0;
    dut_->small_run = 0;
    dut_->fire = 0;
  }

  void set_config() {
    dut_->nco_step = step_;
    dut_->dc_shift = dc_shift_;
    for (int e = 0; e < kElements; ++e) {
      for (int b = 0; b < kGainW; ++b) {
        int bit = e * kGainW + b;
        uint32_t& word = dut_->gain_trim[bit / 32];
        word = (word & ~(1u << (bit % 32))) | (uint32_t((gains_[e] >> b) & 1) << (bit % 32));
      }
    }
  }

  int tone_sample(const Tone& tone, uint32_t frame) {
    double value = tone.amplitude * std::cos(2 * M_PI * tone.freq * frame / kRfRate + tone.phase);
    return int(clip(std::lround(value), -(1 << (kSampleW - 1)), (1 << (kSampleW - 1)) - 1));
  }

  int make_sample(const Tone& tone, uint32_t frame) {
    if (random_samples_) {
      return int(int64_t(rng_() % (1 << kSampleW)) - (1 << (kSampleW - 1)));
    }
    return tone_sample(tone, frame);
  }

  // Feed one bench's current schedule position into its model
  void feed(Bench& bench, bool small, std::vector<int>& samples, std::vector<int>& valids) {
    samples.assign(bench.lanes, 0);
    valids.assign(bench.lanes, 0);
    if (!bench.run) return;
    int slot = bench.slot();
    int channel = bench.channel();
    uint32_t frame = uint32_t(4 * bench.round + slot) & 0xffff;
    for (int lane = 0; lane < bench.lanes; ++lane) {
      const Tone& tone = small ? small_tones_[channel] : tones_[lane * kChannels + channel];
      int value = make_sample(tone, frame);
      bool valid = std::uniform_real_distribution<double>(0, 1)(rng_) < valid_rate_;
      samples[lane] = value;
      valids[lane] = valid;
      int64_t out_i, out_q;
      int gain = gains_[lane * kChannels + channel];
      if (bench.model[lane * bench.channels + channel].step(valid ? value : 0, gain, dc_shift_,
                                                            step_, frame, slot, channel, out_i,
                                                            out_q)) {
        int input_cycle = bench.cycle;
        uint64_t due = now_ + 23 + bench.retime(slot);
        (void)input_cycle;
        bench.expected[lane].push_back(
            Write{due, channel, bench.round & 0xffff, int(out_i), int(out_q)});
      }
    }
  }

  void drive() {
    std::vector<int> samples, valids;
    feed(full_, false, samples, valids);
    dut_->sched_run = full_.run;
    dut_->sched_cycle = full_.cycle;
    dut_->sched_round = full_.round & 0xffff;
    for (int w = 0; w < (kLanes * kSampleW + 31) / 32; ++w) dut_->sample[w] = 0;
    dut_->sample_valid = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      uint32_t value = uint32_t(samples[lane]) & ((1u << kSampleW) - 1);
      for (int b = 0; b < kSampleW; ++b) {
        int bit = lane * kSampleW + b;
        dut_->sample[bit / 32] |= ((value >> b) & 1u) << (bit % 32);
      }
      dut_->sample_valid |= uint32_t(valids[lane]) << lane;
    }
    feed(small_, true, samples, valids);
    dut_->small_run = small_.run;
    dut_->small_cycle = small_.cycle;
    dut_->small_round = small_.round & 0xffff;
    dut_->small_sample = uint32_t(samples[0]) & ((1u << kSampleW) - 1);
    dut_->small_valid = valids[0];
  }

  static void advance(Bench& bench) {
    if (!bench.run) return;
    if (++bench.cycle == 4 * bench.channels) {
      bench.cycle = 0;
      bench.round = (bench.round + 1) & 0xffff;
    }
  }

  static int field(const uint32_t* words, int lane, int width) {
    int value = 0;
    for (int b = 0; b < width; ++b) {
      int bit = lane * width + b;
      value |= int((words[bit / 32] >> (bit % 32)) & 1u) << b;
    }
    return value;
  }

  static int sign16(int value) { return value >= 32768 ? value - 65536 : value; }

  void check_write(Bench& bench, int lane, int channel, int index, int i, int q) {
    auto& queue = bench.expected[lane];
    char text[256];
    if (queue.empty()) {
      std::snprintf(text, sizeof text, "unexpected write lane %d channel %d index %d at %llu",
                    lane, channel, index, (unsigned long long)now_);
      fail(text);
    }
    Write want = queue.front();
    queue.pop_front();
    if (want.cycle != now_ || want.channel != channel || want.index != index || want.i != i ||
        want.q != q) {
      std::snprintf(text, sizeof text,
                    "lane %d write at %llu channel %d index %d iq (%d,%d), expected at %llu "
                    "channel %d index %d iq (%d,%d)",
                    lane, (unsigned long long)now_, channel, index, i, q,
                    (unsigned long long)want.cycle, want.channel, want.index, want.i, want.q);
      fail(text);
    }
    ++bench.checked;
    if (capture_ && &bench == &full_) {
      int round_in_run = index - capture_from_round_;
      if (round_in_run >= 0) {
        captured_[lane * kChannels + channel].push_back(std::complex<double>(i, q));
      }
    }
  }

  void sample_outputs() {
    for (int lane = 0; lane < kLanes; ++lane) {
      if (!((dut_->write_valid >> lane) & 1u)) continue;
      check_write(full_, lane, field(&dut_->write_channel, lane, 4),
                  field(dut_->write_index.data(), lane, 16),
                  sign16(field(dut_->write_i.data(), lane, 16)),
                  sign16(field(dut_->write_q.data(), lane, 16)));
    }
    if (dut_->small_write_valid) {
      check_write(small_, 0, dut_->small_write_channel, dut_->small_write_index,
                  sign16(dut_->small_write_i), sign16(dut_->small_write_q));
    }
    for (Bench* bench : {&full_, &small_}) {
      for (auto& queue : bench->expected) {
        if (!queue.empty() && queue.front().cycle < now_) {
          char text[160];
          std::snprintf(text, sizeof text, "missing write channel %d index %d due at %llu",
                        queue.front().channel, queue.front().index,
                        (unsigned long long)queue.front().cycle);
          fail(text);
        }
      }
    }
  }

  // One core clock: inputs of cycle now_, then the outputs of cycle now_ + 1
  void tick() {
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    ++now_;
    if (now_ > 20000000) fail("cycle watchdog expired");
  }

  void cycle() {
    set_config();
    drive();
    tick();
    advance(full_);
    advance(small_);
    sample_outputs();
  }

  void start(int round) {
    for (Bench* bench : {&full_, &small_}) {
      bench->run = true;
      bench->cycle = 0;
      bench->round = round;
      for (auto& channel : bench->model) channel.clear();
    }
  }

  void stop(int cycles) {
    full_.run = false;
    small_.run = false;
    for (int k = 0; k < cycles; ++k) cycle();
  }

  void run_rounds(int rounds) {
    for (int k = 0; k < rounds * 4 * kChannels; ++k) cycle();
  }

  void drain() {
    stop(128);
    for (Bench* bench : {&full_, &small_}) {
      for (auto& queue : bench->expected) {
        if (!queue.empty()) fail("writes still expected after drain");
      }
    }
  }

  void randomize_config(bool allow_dc) {
    step_ = uint32_t(rng_() & 0xffff);
    dc_shift_ = allow_dc ? int(rng_() % 16) : 0;
    for (auto& gain : gains_) gain = int(rng_() % 4096);
  }
};

// Frequency of a baseband component after decimation to the output rate
double alias(double freq) {
  double wrapped = std::fmod(freq, kOutRate);
  if (wrapped < -kOutRate / 2) wrapped += kOutRate;
  if (wrapped >= kOutRate / 2) wrapped -= kOutRate;
  return wrapped;
}

double wrap_rf(double freq) {
  double wrapped = std::fmod(freq, kRfRate);
  if (wrapped < -kRfRate / 2) wrapped += kRfRate;
  if (wrapped >= kRfRate / 2) wrapped -= kRfRate;
  return wrapped;
}

// Windowed single-bin amplitude of a complex sequence
double measure(const std::vector<std::complex<double>>& data, double freq) {
  size_t count = data.size();
  std::complex<double> sum = 0;
  double weight = 0;
  for (size_t n = 0; n < count; ++n) {
    double x = 2 * M_PI * n / (count - 1);
    double w = 0.35875 - 0.48829 * std::cos(x) + 0.14128 * std::cos(2 * x) -
               0.01168 * std::cos(3 * x);
    sum += w * data[n] * std::polar(1.0, -2 * M_PI * freq * n / kOutRate);
    weight += w;
  }
  return std::abs(sum) / weight;
}

void test_bit_exact(Harness& h, bool tones) {
  h.random_samples_ = !tones;
  for (int pass = 0; pass < 3; ++pass) {
    h.randomize_config(true);
    if (pass == 0) h.dc_shift_ = 0;
    for (auto& tone : h.tones_) {
      tone = Tone{std::uniform_real_distribution<double>(0.5, 18.0)(h.rng_),
                  std::uniform_real_distribution<double>(100, 8191)(h.rng_),
                  std::uniform_real_distribution<double>(0, 2 * M_PI)(h.rng_)};
    }
    for (auto& tone : h.small_tones_) tone = h.tones_[h.rng_() % h.tones_.size()];
    h.valid_rate_ = (pass == 2) ? 0.9 : 1.0;
    int start_round = (pass == 1) ? 65530 : int(h.rng_() % 1000);
    std::printf("pass %d: step %u dc_shift %d start round %d\n", pass, h.step_, h.dc_shift_,
                start_round);
    h.start(start_round);
    h.run_rounds(120);
    h.drain();
    std::printf("pass %d: %llu full and %llu small writes match\n", pass,
                (unsigned long long)h.full_.checked, (unsigned long long)h.small_.checked);
  }
  if (h.full_.checked < 3 * 100 * kLanes * kChannels) fail("too few writes checked");
}

int g_gap = 40;

void test_restart(Harness& h) {
  h.randomize_config(true);
  h.dc_shift_ = 3;
  h.start(0);
  h.run_rounds(50);
  std::printf("dropping run in mid-cadence\n");
  for (int k = 0; k < 37; ++k) h.cycle();
  // Restart twice, with run low for the given number of cycles
  for (int restart = 0; restart < 2; ++restart) {
    std::printf("run low for %d cycles\n", g_gap);
    h.stop(g_gap);
    h.start(restart == 0 ? 0 : 65530);
    h.run_rounds(30);
    // Stop once inside slot 1 and once inside slot 2
    for (int k = 0; k < (restart == 0 ? 23 : 37); ++k) h.cycle();
  }
  h.run_rounds(30);
  h.drain();
  std::printf("restart: %llu writes match\n", (unsigned long long)h.full_.checked);
}

// Core reset in mid-traffic, then a cadence from the first cycle after it
void test_reset(Harness& h) {
  h.randomize_config(true);
  h.dc_shift_ = 2;
  h.start(40000);
  h.run_rounds(60);
  for (int k = 0; k < 29; ++k) h.cycle();
  std::printf("core reset at cycle %llu\n", (unsigned long long)h.now_);
  for (Bench* bench : {&h.full_, &h.small_}) {
    bench->run = false;
    for (auto& queue : bench->expected) {
      while (!queue.empty() && queue.back().cycle > h.now_) queue.pop_back();
    }
  }
  h.dut_->rst_n = 0;
  h.stop(6);
  h.dut_->rst_n = 1;
  h.start(0);
  h.run_rounds(60);
  h.drain();
  std::printf("reset: %llu writes match\n", (unsigned long long)h.full_.checked);
}

void test_phase(Harness& h) {
  h.randomize_config(false);
  h.start(int(h.rng_() % 60000));
  uint32_t expected = 0;
  bool armed = false;
  int since_fire = 0;
  int fires = 0;
  for (int k = 0; k < 200 * 64; ++k) {
    bool fire = h.full_.cycle == 0 && (h.rng_() % 3 == 0);
    h.dut_->fire = fire;
    if (fire) {
      expected = (h.step_ * uint32_t(4 * h.full_.round)) & 0xffff;
      since_fire = 0;
      armed = true;
      ++fires;
    }
    h.cycle();
    h.dut_->fire = 0;
    ++since_fire;
    if (armed && since_fire >= 2 && h.dut_->nco_phase != expected) {
      fail("captured NCO phase " + std::to_string(h.dut_->nco_phase) + " expected " +
           std::to_string(expected));
    }
    if (k % 3200 == 0) h.step_ = uint32_t(h.rng_() & 0xffff);
  }
  h.drain();
  if (fires < 20) fail("too few fires");
  std::printf("phase: %d fires checked\n", fires);
}

// Passband gain and stopband rejection through the RTL
void test_response(Harness& h) {
  h.random_samples_ = false;
  h.dc_shift_ = 0;
  for (auto& gain : h.gains_) gain = 1024;
  std::vector<double> offsets;
  for (int k = 0; k <= 10; ++k) offsets.push_back(-kPassEdge + 2 * kPassEdge * k / 10);
  for (double f : {6.1, 6.8, 7.6, 8.4, 9.3}) {
    offsets.push_back(f);
    offsets.push_back(-f);
  }
  for (double f : {15.5, 16.3, 17.1, 17.9, 18.65}) {
    offsets.push_back(f);
    offsets.push_back(-f);
  }
  const double amplitude = 8000;
  const int settle_rounds = 24;
  const int measure_rounds = 320;
  double worst_ripple = 0;
  double worst_rejection = 1e9;
  int measured_pass = 0;
  int measured_stop = 0;
  for (int centre = 1; centre <= 10; ++centre) {
    h.step_ = uint32_t(std::lround(centre / kRfRate * 65536.0)) & 0xffff;
    double f0 = h.step_ * kRfRate / 65536.0;
    std::vector<double> wanted(h.tones_.size(), 0);
    std::vector<bool> usable(h.tones_.size(), false);
    std::vector<bool> passband(h.tones_.size(), false);
    for (size_t slot = 0; slot < h.tones_.size(); ++slot) {
      double base = offsets[slot % offsets.size()];
      double repeat = double(slot / offsets.size());
      bool pass = std::fabs(base) <= kPassEdge + 1e-9;
      double offset = pass ? base * (1.0 - 0.01 * repeat) : base + 0.013 * repeat;
      double rf = wrap_rf(f0 + offset);
      h.tones_[slot] = Tone{std::fabs(rf), amplitude, 0.37 * slot};
      double other = wrap_rf(-rf - f0);
      double distance = std::fabs(alias(offset) - alias(other));
      distance = std::min(distance, kOutRate - distance);
      wanted[slot] = offset;
      passband[slot] = pass;
      usable[slot] = distance > 0.4 && std::fabs(rf) > 0.2 && std::fabs(rf) < kRfRate / 2 - 0.2;
    }
    h.capture_from_round_ = settle_rounds;
    h.captured_.clear();
    h.capture_ = true;
    h.start(0);
    h.run_rounds(settle_rounds + measure_rounds + 2);
    h.drain();
    h.capture_ = false;
    double centre_ripple = 0;
    double centre_rejection = 1e9;
    for (size_t slot = 0; slot < h.tones_.size(); ++slot) {
      if (!usable[slot]) continue;
      auto data = h.captured_[int(slot)];
      if (data.size() < size_t(measure_rounds)) fail("short capture");
      data.resize(measure_rounds);
      double gain = measure(data, alias(wanted[slot])) / (kBasebandGain * amplitude);
      double gain_db = 20 * std::log10(std::max(gain, 1e-12));
      if (passband[slot]) {
        centre_ripple = std::max(centre_ripple, std::fabs(gain_db));
        ++measured_pass;
      } else {
        centre_rejection = std::min(centre_rejection, -gain_db);
        ++measured_stop;
      }
    }
    std::printf("centre %.3f MHz: passband deviation %.4f dB, stopband rejection %.1f dB\n", f0,
                centre_ripple, centre_rejection);
    worst_ripple = std::max(worst_ripple, centre_ripple);
    worst_rejection = std::min(worst_rejection, centre_rejection);
  }
  std::printf("response: %d passband and %d stopband tones, worst deviation %.4f dB, worst "
              "rejection %.1f dB\n",
              measured_pass, measured_stop, worst_ripple, worst_rejection);
  if (measured_pass < 400 || measured_stop < 600) fail("too few tones measured");
  if (worst_ripple >= kRippleLimitDb) fail("passband deviation above 0.05 dB");
  if (worst_rejection < kRejectionLimitDb) fail("stopband rejection below 70 dB");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* arg;
  if ((arg = Verilated::commandArgsPlusMatch("test=")) && *arg) g_test = std::string(arg + 6);
  if ((arg = Verilated::commandArgsPlusMatch("seed=")) && *arg) g_seed = std::stoull(arg + 6);
  if ((arg = Verilated::commandArgsPlusMatch("name=")) && *arg) g_name = std::string(arg + 6);
  if ((arg = Verilated::commandArgsPlusMatch("gap=")) && *arg) g_gap = std::stoi(arg + 5);
  else g_name = "demod_" + g_test;
  std::printf("demod test %s seed %llu\n", g_test.c_str(), (unsigned long long)g_seed);
  Harness h;
  h.reset();
  if (g_test == "random") {
    test_bit_exact(h, false);
  } else if (g_test == "tone") {
    test_bit_exact(h, true);
  } else if (g_test == "restart") {
    test_restart(h);
  } else if (g_test == "reset") {
    test_reset(h);
  } else if (g_test == "phase") {
    test_phase(h);
  } else if (g_test == "response") {
    test_response(h);
  } else {
    fail("unknown test " + g_test);
  }
  h.dut_->final();
  std::printf("PASS %s\n", g_name.c_str());
  return 0;
}
