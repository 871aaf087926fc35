// Gain trim from the probe's band

#pragma once

namespace jbf {

// Magnitude response of the quantized HB1 and HB2 cascade at a baseband frequency, MHz
double cascade_response(double mhz);

// Largest sum of the two images' step responses of a tone at f with the carrier fc, MHz
double image_peak(double f, double fc);

// Largest image_peak over the band f_lo to f_hi, MHz
double band_peak(double f_lo, double f_hi, double fc);

// GAIN_TRIM of every live channel for a probe band f_lo to f_hi and the carrier fc, MHz
unsigned gain_trim_for_band(double f_lo, double f_hi, double fc);

int trim_selftest();

}  // namespace jbf
