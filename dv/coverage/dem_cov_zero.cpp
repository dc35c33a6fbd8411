// Clears every coverage count of the running model
#include "verilated.h"
#include "verilated_cov.h"

extern "C" void dem_cov_zero() { Verilated::threadContextp()->coveragep()->zero(); }
