// Demodulation to baseband

#include <algorithm>
#include <cmath>

#include "jbf_fixed.h"
#include "jbf_stages.h"

namespace jbf {

namespace {

const int kHb1Half[6] = {283, 0, -1832, 0, 9743, 16384};
const int kHb2Half[16] = {-14, 0, 58, 0, -163, 0, 376, 0, -770, 0, 1501, 0, -3093, 0, 10297, 16384};

// NCO amplitude, the full 18-bit range
constexpr int64_t kNcoAmplitude = 131071;

int64_t round_shift(int64_t a, int n) { return (a + (int64_t{1} << (n - 1))) >> n; }

int64_t saturate(int64_t a, int width) {
  int64_t high = (int64_t{1} << (width - 1)) - 1;
  return std::clamp(a, -high - 1, high);
}

// Saturate and count a clamp
int64_t saturate_counted(int64_t a, int width, uint64_t* clamps) {
  int64_t out = saturate(a, width);
  *clamps += out != a;
  return out;
}

int nco_table(int i) {
  static int quarter[513];
  static bool ready = false;
  if (!ready) {
    for (int j = 0; j <= 512; j++)
      quarter[j] = int(std::lround(double(kNcoAmplitude) * std::sin(2.0 * M_PI * j / 2048.0)));
    ready = true;
  }
  i &= 2047;
  if (i >= 1024) return -nco_table(i - 1024);
  if (i >= 512) return quarter[1024 - i];
  return quarter[i];
}

}  // namespace

const std::vector<int>& hb1_coefficients() {
  static std::vector<int> taps;
  if (taps.empty())
    for (int j = 0; j < 11; j++) taps.push_back(kHb1Half[j <= 5 ? j : 10 - j]);
  return taps;
}

const std::vector<int>& hb2_coefficients() {
  static std::vector<int> taps;
  if (taps.empty())
    for (int j = 0; j < 31; j++) taps.push_back(kHb2Half[j <= 15 ? j : 30 - j]);
  return taps;
}

void nco(unsigned step, int64_t frame, int* cosine, int* negative_sine) {
  unsigned p = unsigned((uint64_t(step) * uint64_t(frame & 0xFFFF)) & 0xFFFF);
  int i = int(((p >> 5) + ((p >> 4) & 1)) & 2047);
  int d = int(p & 31);
  if (d >= 16) d -= 32;
  int64_t r = 1608 * int64_t(d);
  int64_t t_i = nco_table(i);
  int64_t t_c = nco_table(i + 512);
  *cosine = int(std::clamp<int64_t>(t_c - round_shift(t_i * r, 24), -kNcoAmplitude, kNcoAmplitude));
  *negative_sine = int(std::clamp<int64_t>(-t_i - round_shift(t_c * r, 24), -kNcoAmplitude, kNcoAmplitude));
}

void Demodulator::reset(int64_t acquired_frame) {
  acquired_frame_ = acquired_frame;
  next_frame_ = 0;
  first_round_ = 0;
  clamps_ = 0;
  for (Channel& channel : channels_) channel = Channel();
  for (auto& history : baseband_) history.clear();
}

// Advance every channel through the frames of the given round and all before it
void Demodulator::run_to_round(const Config& config, FrameSource& frames, int64_t round) {
  const std::vector<int>& h1 = hb1_coefficients();
  const std::vector<int>& h2 = hb2_coefficients();
  while (next_frame_ < 4 * (round + 1)) {
    int64_t f = next_frame_++;
    const std::array<int16_t, 128>& samples = frames.frame(acquired_frame_ + f);
    int cosine = 0;
    int negative_sine = 0;
    nco(config.nco_step, f, &cosine, &negative_sine);
    double phi = 2.0 * M_PI * double((uint64_t(config.nco_step) * uint64_t(f & 0xFFFF)) & 0xFFFF) / 65536.0;
    double ideal_cos = std::cos(phi);
    double ideal_nsin = -std::sin(phi);

    for (int slot = 0; slot < 128; slot++) {
      Channel& state = channels_[slot];
      int c = slot % 16;
      int element = config.channel_map[slot] & 127;
      int64_t x = config.dead[element] ? 0 : samples[slot];
      double ideal_x = double(x);

      // Remove DC and trim the gain, 4 bits below the input LSB
      int k = int(config.dc_shift & 15);
      int64_t y = x * 16 - round_shift(state.mean, 12);
      state.mean = k == 0 ? 0 : state.mean + ((x * 65536 - state.mean) >> k);
      double ideal_y = ideal_x - state.ideal_mean;
      state.ideal_mean = k == 0 ? 0.0 : state.ideal_mean + (ideal_x - state.ideal_mean) / double(1 << k);
      int64_t g = config.gain_trim[slot] & 0xFFF;
      int64_t z = saturate_counted(round_shift(y * g, 10), 19, &clamps_);
      double ideal_z = ideal_y * g / 1024.0;

      // Mix to 3 bits below the ring LSB, and the ideal value to ring LSB
      int64_t v_i = saturate_counted(round_shift(z * cosine, 16), 20, &clamps_);
      int64_t v_q = saturate_counted(round_shift(z * negative_sine, 16), 20, &clamps_);
      state.v[f % 11] = {v_i, v_q};
      state.ideal_v[f % 11] = {4.0 * ideal_z * ideal_cos, 4.0 * ideal_z * ideal_nsin};

      // HB1 on frames of the channel's parity
      if ((f & 1) == (c & 1)) {
        int64_t sum_i = 0, sum_q = 0;
        std::complex<double> ideal_sum = 0.0;
        for (int j = 0; j <= 10; j++) {
          if (f - j < 0) continue;
          sum_i += h1[j] * state.v[(f - j) % 11].real();
          sum_q += h1[j] * state.v[(f - j) % 11].imag();
          ideal_sum += double(h1[j]) * state.ideal_v[(f - j) % 11];
        }
        state.u[(f / 2) % 31] = {saturate_counted((sum_i + (1 << 14)) >> 15, 20, &clamps_),
                                 saturate_counted((sum_q + (1 << 14)) >> 15, 20, &clamps_)};
        state.ideal_u[(f / 2) % 31] = ideal_sum / 32768.0;
      }

      // HB2 once per round, from the frame of the channel's slot
      if ((f & 3) == (c & 3)) {
        int64_t sum_i = 0, sum_q = 0;
        std::complex<double> ideal_sum = 0.0;
        for (int j = 0; j <= 30; j++) {
          int64_t source = f - 2 * j;
          if (source < 0) continue;
          sum_i += h2[j] * state.u[(source / 2) % 31].real();
          sum_q += h2[j] * state.u[(source / 2) % 31].imag();
          ideal_sum += double(h2[j]) * state.ideal_u[(source / 2) % 31];
        }
        Sample out;
        out.exact = {int(saturate_counted((sum_i + (1 << 17)) >> 18, 16, &clamps_)),
                     int(saturate_counted((sum_q + (1 << 17)) >> 18, 16, &clamps_))};
        out.unrounded = {double(sum_i) / 262144.0, double(sum_q) / 262144.0};
        out.ideal = ideal_sum / 32768.0;
        baseband_[slot].push_back(out);
      }
    }
  }
}

const Demodulator::Sample* Demodulator::sample(int slot, int64_t round) const {
  int64_t index = round - first_round_;
  if (round < 0 || index < 0 || index >= int64_t(baseband_[slot].size())) return nullptr;
  return &baseband_[slot][index];
}

// Keep the history a line can still reach
void Demodulator::forget_before(int64_t round) {
  while (first_round_ < round && !baseband_[0].empty()) {
    for (auto& history : baseband_)
      if (!history.empty()) history.pop_front();
    first_round_++;
  }
}

}  // namespace jbf
