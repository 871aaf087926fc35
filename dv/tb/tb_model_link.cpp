// Reference model sources, built with the testbench

#include "../model/jbf_afe_model.cpp"
#include "../model/jbf_apod_model.cpp"
#include "../model/jbf_delay_model.cpp"
#include "../model/jbf_demod_model.cpp"
#include "../model/jbf_geometry.cpp"
#include "../model/jbf_packet.cpp"
#include "../model/jbf_post_model.cpp"
#include "../model/jbf_receive.cpp"
#include "../model/jbf_selftest.cpp"
#include "../model/jbf_sum_model.cpp"
#include "../model/jbf_transmit.cpp"
#include "../model/jbf_trim.cpp"
