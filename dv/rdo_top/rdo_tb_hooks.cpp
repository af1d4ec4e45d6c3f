// Simulator hooks of the readout testbench
#include "verilated.h"

// Assertion failures count as errors without stopping, so that the test can report them
extern "C" void rdo_tb_continue_on_error() {
  Verilated::threadContextp()->errorLimit(1 << 30);
}

extern "C" int rdo_tb_error_count() {
  return Verilated::threadContextp()->errorCount();
}
