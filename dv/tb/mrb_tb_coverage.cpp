#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// mrb_tb_exit ends the run through _Exit, which skips the coverage write of the generated main
extern "C" void mrb_tb_coverage_write() {
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
}
