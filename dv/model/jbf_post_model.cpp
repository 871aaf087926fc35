// Post filter and output gain

#include <algorithm>
#include <cmath>

#include "jbf_fixed.h"
#include "jbf_stages.h"

namespace jbf {

namespace {

// One half-band stage, output i centred on input 2i
std::vector<int64_t> halfband_exact(const std::vector<int64_t>& u, const std::vector<int>& h) {
  std::vector<int64_t> v((u.size() + 1) / 2);
  for (size_t i = 0; i < v.size(); i++) {
    int64_t sum = 0;
    for (size_t k = 0; k < h.size(); k++) {
      int64_t index = int64_t(2 * i) + 15 - int64_t(k);
      if (index >= 0 && index < int64_t(u.size())) sum += int64_t(h[k]) * u[index];
    }
    v[i] = floor_div(sum + (1 << 14), 1 << 15);
  }
  return v;
}

std::vector<double> halfband_ideal(const std::vector<double>& u, const std::vector<int>& h) {
  std::vector<double> v((u.size() + 1) / 2);
  for (size_t i = 0; i < v.size(); i++) {
    double sum = 0;
    for (size_t k = 0; k < h.size(); k++) {
      int64_t index = int64_t(2 * i) + 15 - int64_t(k);
      if (index >= 0 && index < int64_t(u.size())) sum += h[k] * u[index];
    }
    v[i] = sum / 32768.0;
  }
  return v;
}

int64_t apply_gain(int64_t y, unsigned gain, bool* saturated) {
  int64_t p = y * int64_t(gain);
  int64_t magnitude = (std::llabs(p) + (int64_t{1} << 19)) >> 20;
  int64_t r = p < 0 ? -magnitude : magnitude;
  int64_t out = std::clamp<int64_t>(r, -32768, 32767);
  if (out != r) *saturated = true;
  return out;
}

// Wide format: 16 fraction bits kept below the output LSB, the same two clamp values
constexpr int64_t kWideLow = -32768 * (int64_t{1} << 16);
constexpr int64_t kWideHigh = 32767 * (int64_t{1} << 16);

int64_t apply_gain_wide(int64_t y, unsigned gain, bool* saturated) {
  int64_t p = y * int64_t(gain);
  int64_t magnitude = (std::llabs(p) + (int64_t{1} << 3)) >> 4;
  int64_t r = p < 0 ? -magnitude : magnitude;
  int64_t out = std::clamp<int64_t>(r, kWideLow, kWideHigh);
  if (out != r) *saturated = true;
  return out;
}

}  // namespace

size_t run_length(unsigned depth, unsigned decim_log2) { return depth + 15 * ((1u << decim_log2) - 1); }

size_t kept_outputs(size_t run, unsigned decim_log2) { return (run - 15 * ((size_t{1} << decim_log2) - 1)) >> decim_log2; }

std::vector<double> post_mixed(const std::vector<double>& x, unsigned decim_log2, unsigned gain, bool round_filter,
                               bool round_output, bool wide) {
  // Scale to the filter input
  std::vector<double> u(x.size());
  for (size_t n = 0; n < x.size(); n++) u[n] = round_filter ? std::floor((x[n] + 8.0) / 16.0) : x[n] / 16.0;

  // Run the half-band cascade
  const std::vector<int>& h = hb2_coefficients();
  for (unsigned stage = 0; stage < decim_log2; stage++) {
    std::vector<double> v((u.size() + 1) / 2);
    for (size_t i = 0; i < v.size(); i++) {
      double sum = 0;
      for (size_t k = 0; k < h.size(); k++) {
        int64_t index = int64_t(2 * i) + 15 - int64_t(k);
        if (index >= 0 && index < int64_t(u.size())) sum += h[k] * u[index];
      }
      v[i] = round_filter ? std::floor((sum + 16384.0) / 32768.0) : sum / 32768.0;
    }
    u = v;
  }

  // Apply the gain
  size_t kept = kept_outputs(x.size(), decim_log2);
  std::vector<double> out(kept);
  for (size_t m = 0; m < kept; m++) {
    double p = u[m] * double(gain);
    if (round_output && wide) {
      double magnitude = std::floor((std::fabs(p) + 8.0) / 16.0);
      out[m] = std::clamp(p < 0 ? -magnitude : magnitude, double(kWideLow), double(kWideHigh)) / 65536.0;
    } else if (round_output) {
      double magnitude = std::floor((std::fabs(p) + 524288.0) / 1048576.0);
      out[m] = std::clamp(p < 0 ? -magnitude : magnitude, -32768.0, 32767.0);
    } else {
      out[m] = p / 1048576.0;
    }
  }
  return out;
}

// One component of one beam through the filter cascade and the gain
PostOutput post_component(const std::vector<int64_t>& x, const std::vector<double>& ideal, unsigned decim_log2,
                          unsigned gain, const std::vector<int>& hb2) {
  PostOutput out;
  std::vector<int64_t> u(x.size());
  for (size_t n = 0; n < x.size(); n++) u[n] = floor_div(x[n] + (1 << 3), 1 << 4);
  std::vector<double> w(ideal.size());
  for (size_t n = 0; n < ideal.size(); n++) w[n] = ideal[n] * 4096.0;
  for (unsigned stage = 0; stage < decim_log2; stage++) {
    u = halfband_exact(u, hb2);
    w = halfband_ideal(w, hb2);
  }
  size_t kept = kept_outputs(x.size(), decim_log2);
  out.exact.resize(kept);
  out.wide.resize(kept);
  out.unrounded.resize(kept);
  out.ideal.resize(kept);
  for (size_t m = 0; m < kept; m++) {
    out.exact[m] = int16_t(apply_gain(u[m], gain, &out.saturated));
    out.wide[m] = int32_t(apply_gain_wide(u[m], gain, &out.wide_saturated));
    out.unrounded[m] = double(u[m]) * double(gain) / 1048576.0;
    out.ideal[m] = w[m] * gain / 256.0 / 4096.0;
  }
  return out;
}

}  // namespace jbf
