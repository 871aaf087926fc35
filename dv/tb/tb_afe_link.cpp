// Receive-front model, built with the testbench

#include "../unit/afe/afe_model.cpp"
