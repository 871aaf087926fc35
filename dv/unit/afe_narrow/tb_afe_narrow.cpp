// Receive front test, two lanes of two channels

#include "../afe/afe_model.cpp"
#include "../afe/tb_afe.cpp"
