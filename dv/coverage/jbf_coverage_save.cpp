// Coverage dump at the end of a run

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void jbf_coverage_write() { Verilated::threadContextp()->coveragep()->write(); }
