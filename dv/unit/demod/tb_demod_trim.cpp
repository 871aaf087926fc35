// Gain trim rule of the reference model, built with the demodulator bench

#include "../../model/jbf_demod_model.cpp"
#include "../../model/jbf_trim.cpp"
