#include <cstdio>
#include <cstdlib>

// ends the run with a status after the verdict line, which $fatal would follow with its own lines
extern "C" void mrb_tb_exit(int code) {
  std::fflush(stdout);
  std::fflush(stderr);
  std::_Exit(code);
}
