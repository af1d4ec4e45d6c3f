// Error count of the simulation context, so the testbench can report failed assertions
#include "verilated.h"

extern "C" int tb_error_count() { return static_cast<int>(Verilated::threadContextp()->errorCount()); }
