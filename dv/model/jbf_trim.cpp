// Gain trim from the probe's band

#include "jbf_trim.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>

#include "jbf_stages.h"

namespace jbf {

namespace {

// Step of the frequency scan over a band, MHz
constexpr double kBandStep = 0.001;

// Ring full scale, input full scale, margin below the ring's top
constexpr double kRingFullScale = 32767.0;
constexpr double kInputFullScale = 8191.0;
constexpr double kMarginDb = 1.0;
constexpr double kTrimMax = 2.0;
constexpr double kTrimUnity = 1024.0;
constexpr double kRateMhz = kRfRate * 1e-6;

// Cascade impulse response at the RF rate, HB2 taps on every second frame, in units of 1
const std::vector<double>& cascade_taps() {
  static const std::vector<double> taps = [] {
    const std::vector<int>& first = hb1_coefficients();
    const std::vector<int>& second = hb2_coefficients();
    std::vector<double> joined(first.size() + 2 * (second.size() - 1), 0.0);
    for (size_t i = 0; i < first.size(); i++)
      for (size_t j = 0; j < second.size(); j++) joined[i + 2 * j] += double(first[i]) * second[j] / (32768.0 * 32768.0);
    return joined;
  }();
  return taps;
}

// Partial sums of the cascade response to a tone at a baseband frequency that starts at frame 0
std::vector<std::complex<double>> step_sums(double mhz) {
  const std::vector<double>& taps = cascade_taps();
  std::vector<std::complex<double>> sums(taps.size());
  std::complex<double> sum = 0.0;
  for (size_t k = 0; k < taps.size(); k++) {
    sum += taps[k] * std::polar(1.0, -2.0 * M_PI * mhz * k / kRateMhz);
    sums[k] = sum;
  }
  return sums;
}

}  // namespace

double cascade_response(double mhz) { return std::abs(step_sums(mhz).back()); }

double image_peak(double f, double fc) {
  std::vector<std::complex<double>> direct = step_sums(f - fc);
  std::vector<std::complex<double>> image = step_sums(f + fc);
  double largest = 0.0;
  for (size_t n = 0; n < direct.size(); n++) largest = std::max(largest, std::abs(direct[n]) + std::abs(image[n]));
  return largest;
}

double band_peak(double f_lo, double f_hi, double fc) {
  double low = std::min(f_lo, f_hi);
  double high = std::max(f_lo, f_hi);
  int steps = int(std::ceil((high - low) / kBandStep));
  double largest = 0.0;
  for (int k = 0; k <= steps; k++) largest = std::max(largest, image_peak(std::min(high, low + k * kBandStep), fc));
  return largest;
}

unsigned gain_trim_for_band(double f_lo, double f_hi, double fc) {
  double peak = 2.0 * kInputFullScale * band_peak(f_lo, f_hi, fc);
  double limit = kRingFullScale * std::pow(10.0, -kMarginDb / 20.0);
  double g = peak > 0.0 ? std::min(kTrimMax, limit / peak) : kTrimMax;
  return unsigned(std::floor(kTrimUnity * g));
}

// Figures of Demodulation, Scaling and headroom
int trim_selftest() {
  int failures = 0;
  auto expect = [&](bool condition, const char* what, double value) {
    std::printf("trim selftest: %s: %.4f%s\n", what, value, condition ? "" : ", out of range");
    failures += !condition;
  };

  // Print the cascade response at the stated frequencies
  double flattest = 0.0;
  for (double f = 0.0; f <= 3.3; f += 0.001)
    flattest = std::max(flattest, std::fabs(20.0 * std::log10(cascade_response(f))));
  expect(flattest < 0.05, "largest deviation up to 3.3 MHz, dB", flattest);
  expect(std::fabs(cascade_response(4.5) - 0.64) < 0.01, "H at 4.5 MHz", cascade_response(4.5));
  expect(std::fabs(cascade_response(5.0) - 0.26) < 0.01, "H at 5 MHz", cascade_response(5.0));
  double stopband = 0.0;
  for (double f = 6.075; f <= 9.375; f += 0.001) stopband = std::max(stopband, cascade_response(f));
  expect(20.0 * std::log10(stopband) < -70.0, "largest H from 6.075 to 9.375 MHz, dB", 20.0 * std::log10(stopband));
  expect(std::fabs(cascade_response(-4.5) - cascade_response(4.5)) < 1e-12, "H(-4.5 MHz) - H(4.5 MHz)",
         cascade_response(-4.5) - cascade_response(4.5));

  // Trims of the stated bands
  double out = gain_trim_for_band(3.5, 6.5, 5.0) / kTrimUnity;
  expect(std::fabs(out - 1.61) < 0.01, "trim, 3.5 to 6.5 MHz at 5 MHz (second image out)", out);
  double low = gain_trim_for_band(1.75, 3.25, 2.5) / kTrimUnity;
  expect(std::fabs(low - 0.99) < 0.01, "trim, 1.75 to 3.25 MHz at 2.5 MHz", low);
  double both = gain_trim_for_band(0.5, 1.5, 1.0) / kTrimUnity;
  expect(std::fabs(both - 0.84) < 0.01, "trim, 0.5 to 1.5 MHz at 1 MHz (both images whole)", both);
  expect(both < low && low < out, "trims in order of the second image's share", low);

  // Check the bound on a full-scale tone that starts abruptly, in double precision
  struct Band {
    double low, high, carrier;
  };
  const Band bands[] = {{3.5, 6.5, 5.0}, {1.75, 3.25, 2.5}, {0.5, 1.5, 1.0}, {2.6, 4.4, 3.5}};
  const std::vector<double>& taps = cascade_taps();
  for (const Band& band : bands) {
    double g = gain_trim_for_band(band.low, band.high, band.carrier) / kTrimUnity;
    double worst = 0.0;
    for (double f = band.low; f <= band.high + 1e-9; f += 0.05) {
      for (double phase = 0.0; phase < M_PI; phase += M_PI / 6.0) {
        for (size_t n = 0; n < taps.size(); n++) {
          std::complex<double> out = 0.0;
          for (size_t k = 0; k <= n; k++) {
            double t = double(n - k);
            double x = kInputFullScale * std::cos(2.0 * M_PI * f * t / kRateMhz + phase);
            out += taps[k] * 4.0 * g * x * std::polar(1.0, -2.0 * M_PI * band.carrier * t / kRateMhz);
          }
          worst = std::max({worst, std::fabs(out.real()), std::fabs(out.imag())});
        }
      }
    }
    double below = 20.0 * std::log10(kRingFullScale / worst);
    expect(below >= kMarginDb - 0.05 && below < kMarginDb + 1.0, "dB below the ring's top, abrupt full-scale tones", below);
  }
  std::printf("trim selftest: %d failures\n", failures);
  return failures;
}

}  // namespace jbf
