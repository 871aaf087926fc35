// Demodulator unit test

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_demod.h"
#include "../../model/jbf_trim.h"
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

// Stages that saturate, in the order of the datapath
enum ClampStage { kClampTrim = 0, kClampHb1 = 1, kClampRing = 2, kClampStages = 3 };
const char* const kClampNames[kClampStages] = {"gain trim", "HB1", "ring word"};

struct Clamps {
  bool stage[kClampStages] = {};
};

// The mixer has no saturation: a trimmed sample within 19 bits times an NCO
// word within +-131,071, rounded, stays within this bound
constexpr int64_t kMixBound = 524284;
int64_t g_peak_mix = 0;

// One channel of the demodulator
struct ChannelModel {
  int64_t mean = 0;
  int64_t peak_ring = 0;  // largest |w| before its clamp
  int64_t peak_half = 0;  // largest |u| before its clamp
  std::vector<int64_t> base[2];
  std::vector<int64_t> half[2];
  void clear() {
    mean = 0;
    peak_ring = 0;
    peak_half = 0;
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
            int slot, int channel, int64_t& out_i, int64_t& out_q, Clamps& clamps) {
    clamps = Clamps();
    int64_t y = int64_t(sample) * 16 - round_shift(mean, 12);
    if (dc_shift == 0) {
      mean = 0;
    } else {
      mean = mean + ((int64_t(sample) * 65536 - mean) >> dc_shift);
    }
    int64_t trimmed = round_shift(y * gain, 10);
    int64_t z = clip_bits(trimmed, 19);
    clamps.stage[kClampTrim] = z != trimmed;
    int cosine, nsine;
    g_nco.lookup(step_value, frame, cosine, nsine);
    int64_t lo[2] = {cosine, nsine};
    int64_t k = int64_t(base[0].size());
    for (int comp = 0; comp < 2; ++comp) {
      int64_t mixed = round_shift(z * lo[comp], 16);
      g_peak_mix = std::max(g_peak_mix, std::abs(mixed));
      if (std::abs(mixed) > kMixBound) {
        fail("mixer product " + std::to_string(mixed) + " beyond the bound of " +
             std::to_string(kMixBound));
      }
      base[comp].push_back(mixed);
      half[comp].push_back(0);
    }
    if ((slot & 1) != (channel & 1)) return false;
    for (int comp = 0; comp < 2; ++comp) {
      const auto& v = base[comp];
      int64_t acc = at(v, k - 5) * 16384 + 16384;
      for (int p = 0; p < 3; ++p) acc += kHb1[2 * p] * (at(v, k - 2 * p) + at(v, k - 10 + 2 * p));
      int64_t raw = acc >> 15;
      half[comp][size_t(k)] = clip_bits(raw, 20);
      peak_half = std::max(peak_half, std::abs(raw));
      if (half[comp][size_t(k)] != raw) clamps.stage[kClampHb1] = true;
    }
    if (slot != (channel & 3)) return false;
    int64_t out[2];
    for (int comp = 0; comp < 2; ++comp) {
      const auto& u = half[comp];
      int64_t acc = at(u, k - 30) * 16384 + 131072;
      for (int p = 0; p < 8; ++p) acc += kHb2[2 * p] * (at(u, k - 4 * p) + at(u, k - 60 + 4 * p));
      int64_t raw = acc >> 18;
      out[comp] = clip_bits(raw, 16);
      peak_ring = std::max(peak_ring, std::abs(raw));
      if (out[comp] != raw) clamps.stage[kClampRing] = true;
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

// Clamp events of the reference against the pulses of one instance. Each event
// has a window from the cycle after its input sample to 48 cycles after the
// write of the first baseband sample that depends on the clamped value.
constexpr uint64_t kClipLatency = 48;

struct ClipMonitor {
  struct Event {
    uint64_t low;
    uint64_t high;
    uint64_t reference;  // input cycle, or the write cycle for the ring word
    int stage;
    int lane;
    int channel;
  };
  std::vector<Event> events;
  std::map<int, std::vector<size_t>> open;  // events waiting for their channel's next write
  std::vector<uint64_t> pulses;
  uint64_t counts[kClampStages] = {};
  uint64_t matched = 0;
  uint64_t dropped = 0;
  uint64_t checked_pulses = 0;
  uint64_t worst_delay[kClampStages] = {};

  void add(int stage, int lane, int channel, int key, uint64_t input_cycle, int64_t write_cycle) {
    counts[stage]++;
    Event event{input_cycle + 1, 0, input_cycle, stage, lane, channel};
    if (write_cycle >= 0) {
      event.high = uint64_t(write_cycle) + kClipLatency;
      event.reference = uint64_t(write_cycle);
      events.push_back(event);
    } else {
      events.push_back(event);
      open[key].push_back(events.size() - 1);
    }
  }

  // A write of the channel ends the windows of its earlier clamps
  void close(int key, uint64_t write_cycle) {
    auto found = open.find(key);
    if (found == open.end()) return;
    for (size_t index : found->second) events[index].high = write_cycle + kClipLatency;
    open.erase(found);
  }

  // A frame whose write never comes, because run fell, keeps the longest window a write could have
  void close_all(int channels) {
    for (auto& entry : open) {
      for (size_t index : entry.second) {
        events[index].high = events[index].low + uint64_t(3 * channels + 28) + kClipLatency;
      }
    }
    open.clear();
  }

  // Check every event and pulse up to now; with cut, events still in flight at now are lost
  void evaluate(const char* label, uint64_t now, bool cut, int channels) {
    if (cut) {
      for (auto& entry : open)
        for (size_t index : entry.second) events[index].high = UINT64_MAX;
      open.clear();
    } else {
      close_all(channels);
    }
    for (const Event& event : events) {
      auto first = std::lower_bound(pulses.begin(), pulses.end(), event.low);
      if (first != pulses.end() && *first <= event.high) {
        matched++;
        uint64_t delay = *first > event.reference ? *first - event.reference : 0;
        worst_delay[event.stage] = std::max(worst_delay[event.stage], delay);
        continue;
      }
      if (cut && event.high >= now) {
        dropped++;
        continue;
      }
      char text[256];
      std::snprintf(text, sizeof text,
                    "%s: %s clamp of lane %d channel %d (%s at cycle %llu) raised no pulse from "
                    "cycle %llu to %llu",
                    label, kClampNames[event.stage], event.lane, event.channel,
                    event.stage == kClampRing ? "write" : "input",
                    (unsigned long long)event.reference, (unsigned long long)event.low,
                    (unsigned long long)event.high);
      fail(text);
    }

    // Every pulse lies in the window of some clamp
    size_t next = 0;
    uint64_t reach = 0;
    for (uint64_t pulse : pulses) {
      while (next < events.size() && events[next].low <= pulse) {
        reach = std::max(reach, events[next].high);
        next++;
      }
      if (next == 0 || reach < pulse) {
        char text[160];
        std::snprintf(text, sizeof text, "%s: clamp pulse at cycle %llu with no clamp before it",
                      label, (unsigned long long)pulse);
        fail(text);
      }
      checked_pulses++;
    }
    events.clear();
    pulses.clear();
  }

  void report(const char* label) const {
    std::printf("%s clamps: %llu gain trim, %llu HB1, %llu ring word; %llu matched, "
                "%llu lost to a reset, %llu pulse cycles\n",
                label, (unsigned long long)counts[kClampTrim], (unsigned long long)counts[kClampHb1],
                (unsigned long long)counts[kClampRing], (unsigned long long)matched,
                (unsigned long long)dropped, (unsigned long long)checked_pulses);
    for (int stage = 0; stage < kClampStages; stage++) {
      if (counts[stage]) {
        std::printf("%s: longest delay of a %s pulse %llu cycles after its %s\n", label,
                    kClampNames[stage], (unsigned long long)worst_delay[stage],
                    stage == kClampRing ? "write" : "input sample");
      }
    }
  }
};

// Schedule, stimulus and reference for one demodulator instance
struct Bench {
  int lanes;
  int channels;
  std::vector<ChannelModel> model;
  std::vector<std::deque<Write>> expected;
  ClipMonitor clips;
  bool run = false;
  int cycle = 0;
  int round = 0;
  int64_t rounds_run = 0;
  uint64_t checked = 0;
  Bench(int lanes_, int channels_)
      : lanes(lanes_), channels(channels_), model(lanes_ * channels_), expected(lanes_) {}
  int slot() const { return cycle / channels; }
  int channel() const { return cycle % channels; }
  int64_t run_frame() const { return 4 * rounds_run + slot(); }
  int retime(int slot_value) const { return channels == 2 ? 2 + slot_value : 3 - slot_value; }
};

struct Tone {
  double freq;
  double amplitude;
  double phase;
  int64_t start = 0;  // first frame of the cadence that carries the tone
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
  // Samples of the full instance by lane, channel and frame of the cadence, in place of the tones
  std::function<int(int, int, int64_t)> source_;
  // A wrong write is reported after one more clock edge, so that the
  // checker's assertions on that write can name the stage first
  std::string wrong_write_;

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

  int tone_sample(const Tone& tone, uint32_t frame, int64_t run_frame) {
    if (run_frame < tone.start) return 0;
    double value = tone.amplitude * std::cos(2 * M_PI * tone.freq * frame / kRfRate + tone.phase);
    return int(clip(std::lround(value), -(1 << (kSampleW - 1)), (1 << (kSampleW - 1)) - 1));
  }

  int make_sample(const Tone& tone, uint32_t frame, int64_t run_frame) {
    if (random_samples_) {
      return int(int64_t(rng_() % (1 << kSampleW)) - (1 << (kSampleW - 1)));
    }
    return tone_sample(tone, frame, run_frame);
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
      int value = (!small && source_) ? source_(lane, channel, bench.run_frame())
                                      : make_sample(tone, frame, bench.run_frame());
      bool valid = std::uniform_real_distribution<double>(0, 1)(rng_) < valid_rate_;
      samples[lane] = value;
      valids[lane] = valid;
      int64_t out_i, out_q;
      int gain = gains_[lane * kChannels + channel];
      int key = lane * bench.channels + channel;
      Clamps clamps;
      bool wrote = bench.model[key].step(valid ? value : 0, gain, dc_shift_, step_, frame, slot,
                                         channel, out_i, out_q, clamps);
      int64_t due = wrote ? int64_t(now_ + 23 + bench.retime(slot)) : -1;
      for (int stage = 0; stage < kClampStages; ++stage) {
        if (clamps.stage[stage]) {
          bench.clips.add(stage, lane, channel, key, now_, stage == kClampRing ? due : -1);
        }
      }
      if (wrote) {
        bench.clips.close(key, uint64_t(due));
        bench.expected[lane].push_back(
            Write{uint64_t(due), channel, bench.round & 0xffff, int(out_i), int(out_q)});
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
      bench.rounds_run++;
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
    if ((want.cycle != now_ || want.channel != channel || want.index != index || want.i != i ||
         want.q != q) && wrong_write_.empty()) {
      std::snprintf(text, sizeof text,
                    "lane %d write at %llu channel %d index %d iq (%d,%d), expected at %llu "
                    "channel %d index %d iq (%d,%d)",
                    lane, (unsigned long long)now_, channel, index, i, q,
                    (unsigned long long)want.cycle, want.channel, want.index, want.i, want.q);
      wrong_write_ = text;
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
    if (dut_->clipped) full_.clips.pulses.push_back(now_);
    if (dut_->small_clipped) small_.clips.pulses.push_back(now_);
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
    if (!wrong_write_.empty()) fail(wrong_write_);
    advance(full_);
    advance(small_);
    sample_outputs();
  }

  void start(int round) {
    for (Bench* bench : {&full_, &small_}) {
      bench->run = true;
      bench->cycle = 0;
      bench->round = round;
      bench->rounds_run = 0;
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
    check_clips(false);
  }

  void check_clips(bool cut) {
    full_.clips.evaluate("full", now_, cut, full_.channels);
    small_.clips.evaluate("small", now_, cut, small_.channels);
  }

  // Largest |w| before its clamp over the given lanes of the full instance
  int64_t peak_ring(int first_lane, int lanes) const {
    int64_t peak = 0;
    for (int lane = first_lane; lane < first_lane + lanes; ++lane)
      for (int channel = 0; channel < kChannels; ++channel)
        peak = std::max(peak, full_.model[lane * kChannels + channel].peak_ring);
    return peak;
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
  h.check_clips(true);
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


// Programmed carrier of an NCO step, MHz
double carrier_mhz(uint32_t step) { return step * kRfRate / 65536.0; }

uint32_t step_for(double mhz) { return uint32_t(std::lround(mhz / kRfRate * 65536.0)) & 0xffff; }

// Clamp counts since a snapshot
struct ClampCount {
  uint64_t stage[kClampStages];
  uint64_t total() const {
    uint64_t sum = 0;
    for (int k = 0; k < kClampStages; ++k) sum += stage[k];
    return sum;
  }
};

ClampCount clamp_count(const Harness& h) {
  ClampCount count;
  for (int stage = 0; stage < kClampStages; ++stage) count.stage[stage] = h.full_.clips.counts[stage];
  return count;
}

ClampCount clamps_since(const Harness& h, const ClampCount& before) {
  ClampCount now = clamp_count(h);
  for (int stage = 0; stage < kClampStages; ++stage) now.stage[stage] -= before.stage[stage];
  return now;
}

void print_clamps(const char* what, const ClampCount& count) {
  std::printf("%s: reference clamps %llu gain trim, %llu HB1, %llu ring word\n", what,
              (unsigned long long)count.stage[kClampTrim], (unsigned long long)count.stage[kClampHb1],
              (unsigned long long)count.stage[kClampRing]);
}

// Stage mix a scenario must produce, so that only the stage under test can explain a pulse
void expect_only(const char* what, const ClampCount& count, int stage, uint64_t at_least) {
  print_clamps(what, count);
  for (int other = 0; other < kClampStages; ++other) {
    if (other == stage) {
      if (count.stage[other] < at_least) fail(std::string(what) + ": too few " + kClampNames[stage] + " clamps");
    } else if (count.stage[other] != 0) {
      fail(std::string(what) + ": the stimulus also clamps the " + kClampNames[other]);
    }
  }
}

// Single samples in a quiet cadence, one lane and channel each
struct Burst {
  int lane;
  int channel;
  int64_t frame;
  int value;
  int length;
};

void quiet_with_bursts(Harness& h, const std::vector<Burst>& bursts) {
  h.random_samples_ = false;
  h.valid_rate_ = 1.0;
  h.source_ = [bursts](int lane, int channel, int64_t frame) {
    for (const Burst& burst : bursts) {
      if (burst.lane == lane && burst.channel == channel && frame >= burst.frame &&
          frame < burst.frame + burst.length)
        return burst.value;
    }
    return 0;
  };
}

// Gain trim above 2 with full-scale samples, and exactly 2 with the extreme codes
void test_clip_trim(Harness& h) {
  h.step_ = step_for(5.0);
  h.dc_shift_ = 0;
  for (auto& gain : h.gains_) gain = 1024;
  h.gains_[2 * kChannels + 5] = 3000;
  h.gains_[6 * kChannels + 14] = 2100;
  h.gains_[0 * kChannels + 0] = 4095;
  h.gains_[4 * kChannels + 7] = 2048;
  quiet_with_bursts(h, {{2, 5, 81, 8191, 1},
                        {6, 14, 162, -8192, 1},
                        {0, 0, 243, 8191, 1},
                        {4, 7, 320, -8192, 1},
                        {4, 7, 400, 8191, 1}});
  ClampCount before = clamp_count(h);
  std::printf("clip_trim: gains 3000, 2100 and 4095 on full-scale samples, 2048 on -8192 and 8191\n");
  h.start(100);
  h.run_rounds(120);
  h.drain();
  expect_only("clip_trim", clamps_since(h, before), kClampTrim, 3);
  if (clamps_since(h, before).stage[kClampTrim] != 3) fail("clip_trim: expected one clamp per sample above a trim of 2");

  // Trim just under 2 where the mean of a full-scale DC level is removed from a sample of the other sign
  h.dc_shift_ = 2;
  for (auto& gain : h.gains_) gain = 1024;
  h.gains_[3 * kChannels + 9] = 2000;
  h.step_ = step_for(9.0);
  quiet_with_bursts(h, {{3, 9, 0, 8191, 200}, {3, 9, 200, -8192, 1}, {3, 9, 201, 8191, 80}});
  before = clamp_count(h);
  std::printf("clip_trim: trim 2000 with DC removal shift 2, a -8192 sample after 200 frames of 8191\n");
  h.start(7);
  h.run_rounds(90);
  h.drain();
  expect_only("clip_trim dc", clamps_since(h, before), kClampTrim, 1);
  std::printf("clip_trim: largest |w| %lld\n", (long long)h.peak_ring(0, kLanes));
}

// Three full-scale frames on the large HB1 taps, placed so that the clamped u never meets the
// HB2 centre tap, which keeps the ring word in range
void test_clip_hb1(Harness& h) {
  h.step_ = 0;
  h.dc_shift_ = 0;
  for (auto& gain : h.gains_) gain = 1024;
  h.gains_[5 * kChannels + 6] = 2048;
  h.gains_[1 * kChannels + 13] = 2048;
  // The clamped u falls on an output frame of its channel, 4r + 2 for channel 6 and 4r + 1 for 13
  quiet_with_bursts(h, {{5, 6, 4 * 29 + 0, 8191, 3}, {1, 13, 4 * 59 + 3, -8192, 3}});
  ClampCount before = clamp_count(h);
  std::printf("clip_hb1: NCO step 0, trim 2048, three frames of 8191 and of -8192\n");
  h.start(200);
  h.run_rounds(100);
  h.drain();
  expect_only("clip_hb1", clamps_since(h, before), kClampHb1, 2);
  int64_t half = std::max(h.full_.model[5 * kChannels + 6].peak_half, h.full_.model[1 * kChannels + 13].peak_half);
  std::printf("clip_hb1: largest u %lld against 524287, largest |w| %lld\n", (long long)half,
              (long long)h.peak_ring(0, kLanes));
}

// Full-scale tones with one image in the passband clamp the ring word on the overshoot of their
// abrupt start, at a trim of 2 and at 1978. The tone at the carrier has phase 0, so its whole
// image lands in I, and starts two frames before an output frame of the channel, where the step
// response of the cascade peaks.
void test_clip_ring(Harness& h) {
  h.random_samples_ = false;
  h.source_ = nullptr;
  h.valid_rate_ = 1.0;
  h.step_ = step_for(5.0);
  h.dc_shift_ = 0;
  for (auto& gain : h.gains_) gain = 1024;
  for (auto& tone : h.tones_) tone = Tone{0, 0, 0};
  double fc = carrier_mhz(h.step_);
  h.gains_[2 * kChannels + 3] = 2048;
  h.tones_[2 * kChannels + 3] = Tone{fc + 1.0, 8191, 0.4, 4 * 30 + 1};
  h.gains_[6 * kChannels + 10] = 1978;
  h.tones_[6 * kChannels + 10] = Tone{fc, 8191, 0.0, 4 * 70};
  ClampCount before = clamp_count(h);
  std::printf("clip_ring: tones 8191 at %.3f MHz, carrier %.3f MHz, trims 2048 and 1978\n", fc + 1.0, fc);
  h.start(1000);
  h.run_rounds(110);
  h.drain();
  ClampCount count = clamps_since(h, before);
  print_clamps("clip_ring", count);
  std::printf("clip_ring: largest |w| %lld at trim 2048, %lld at trim 1978\n",
              (long long)h.full_.model[2 * kChannels + 3].peak_ring,
              (long long)h.full_.model[6 * kChannels + 10].peak_ring);
  if (count.stage[kClampRing] == 0) fail("clip_ring: the ring word never clamps");
  if (count.stage[kClampTrim]) fail("clip_ring: the gain trim clamps");
  if (h.full_.model[6 * kChannels + 10].peak_ring <= 32767) fail("clip_ring: the overshoot at 1978 stays in range");
}

// Probe bands and carriers, MHz
struct Probe {
  double low;
  double high;
  double carrier;
};

const Probe kProbes[kLanes] = {{1.75, 3.25, 2.5}, {2.0, 3.0, 2.5}, {2.6, 4.4, 3.5}, {1.0, 6.0, 3.5},
                               {3.5, 6.5, 5.0},   {1.0, 2.0, 1.5}, {5.0, 10.0, 7.5}, {0.5, 1.5, 1.0}};

// Full-scale tones across each probe's band, starting abruptly, at the rule's trim: nothing clamps.
// The NCO is shared, so each pass puts one probe on every lane.
void test_clip_rule(Harness& h) {
  h.random_samples_ = false;
  h.source_ = nullptr;
  h.valid_rate_ = 1.0;
  h.dc_shift_ = 0;
  for (auto& gain : h.gains_) gain = 1024;
  for (auto& tone : h.small_tones_) tone = Tone{0, 0, 0};
  int64_t worst = 0;
  for (int pass = 0; pass < kLanes; ++pass) {
    const Probe& probe = kProbes[pass];
    h.step_ = step_for(probe.carrier);
    double fc = carrier_mhz(h.step_);
    unsigned trim = jbf::gain_trim_for_band(probe.low, probe.high, fc);
    for (int slot = 0; slot < kLanes * kChannels; ++slot) {
      int channel = slot % kChannels;
      double freq = probe.low + (probe.high - probe.low) * channel / (kChannels - 1);
      h.gains_[slot] = int(trim);
      h.tones_[slot] = Tone{freq, 8191, std::uniform_real_distribution<double>(0, 2 * M_PI)(h.rng_),
                            int64_t(h.rng_() % 48)};
    }
    ClampCount before = clamp_count(h);
    h.start(int(h.rng_() % 65536));
    h.run_rounds(70);
    h.drain();
    ClampCount count = clamps_since(h, before);
    int64_t peak = h.peak_ring(0, kLanes);
    worst = std::max(worst, peak);
    int loudest = 0;
    for (int slot = 0; slot < kLanes * kChannels; ++slot)
      if (h.full_.model[slot].peak_ring == peak) loudest = slot;
    std::printf("clip_rule: largest |w| from the tone at %.3f MHz\n", h.tones_[loudest].freq);
    std::printf("clip_rule: band %.2f to %.2f MHz at %.3f MHz, trim %u (%.3f), largest |w| %lld (%.2f dB "
                "below 32767), %llu clamps\n",
                probe.low, probe.high, fc, trim, trim / 1024.0, (long long)peak,
                20 * std::log10(32767.0 / double(std::max<int64_t>(peak, 1))),
                (unsigned long long)count.total());
    if (count.total() != 0) {
      print_clamps("clip_rule", count);
      fail("a full-scale tone in the band clamps at the rule's trim");
    }
  }
  std::printf("clip_rule: largest |w| over every band %lld, no clamp and no pulse\n", (long long)worst);

  // The lowest frequency of the lower band at the higher band's trim clamps the ring word
  const Probe& lower = kProbes[1];
  const Probe& higher = kProbes[2];
  h.step_ = step_for(lower.carrier);
  unsigned high_trim = jbf::gain_trim_for_band(higher.low, higher.high, carrier_mhz(step_for(higher.carrier)));
  unsigned low_trim = jbf::gain_trim_for_band(lower.low, lower.high, carrier_mhz(h.step_));
  for (int slot = 0; slot < kLanes * kChannels; ++slot) {
    h.gains_[slot] = int(slot % 2 ? high_trim : low_trim);
    h.tones_[slot] = Tone{lower.low, 8191, 0.3 * slot, int64_t(h.rng_() % 48)};
  }
  ClampCount before = clamp_count(h);
  h.start(500);
  h.run_rounds(70);
  h.drain();
  ClampCount count = clamps_since(h, before);
  int64_t low_peak = 0, high_peak = 0;
  for (int slot = 0; slot < kLanes * kChannels; ++slot) {
    int64_t& peak = slot % 2 ? high_peak : low_peak;
    peak = std::max(peak, h.full_.model[slot].peak_ring);
  }
  std::printf("clip_rule: tone at %.2f MHz, carrier %.3f MHz: largest |w| %lld at trim %u, %lld at trim %u\n",
              lower.low, carrier_mhz(h.step_), (long long)low_peak, low_trim, (long long)high_peak, high_trim);
  print_clamps("clip_rule crossed", count);
  if (low_peak > 32767) fail("the lower band's own trim clamps");
  if (count.stage[kClampRing] == 0) fail("the higher band's trim does not clamp the lower band's tone");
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
  } else if (g_test == "clip_trim") {
    test_clip_trim(h);
  } else if (g_test == "clip_hb1") {
    test_clip_hb1(h);
  } else if (g_test == "clip_ring") {
    test_clip_ring(h);
  } else if (g_test == "clip_rule") {
    test_clip_rule(h);
  } else {
    fail("unknown test " + g_test);
  }
  if (!h.wrong_write_.empty()) fail(h.wrong_write_);
  h.full_.clips.report("full");
  h.small_.clips.report("small");
  std::printf("largest mixer product %lld against the bound of %lld\n", (long long)g_peak_mix,
              (long long)kMixBound);
  h.dut_->final();
  std::printf("PASS %s\n", g_name.c_str());
  return 0;
}
