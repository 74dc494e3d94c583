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

#if VM_COVERAGE
static void coverage_write_at_exit(void*) { mrb_tb_coverage_write(); }
#endif

// a failed assertion or $fatal ends the run in vl_fatal, which runs the exit callbacks before exit(1)
extern "C" void mrb_tb_coverage_at_exit() {
#if VM_COVERAGE
  Verilated::addExitCb(coverage_write_at_exit, nullptr);
#endif
}
