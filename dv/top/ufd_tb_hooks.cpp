// Simulator hooks for the top-level testbench
#include "verilated.h"

// Assertion failures count as errors without stopping, so that the testbench can report them
extern "C" void ufd_tb_continue_on_error() {
  Verilated::threadContextp()->errorLimit(1 << 30);
}

extern "C" int ufd_tb_error_count() {
  return Verilated::threadContextp()->errorCount();
}
