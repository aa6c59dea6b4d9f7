#include <cstdio>
#include <cstdlib>

// leave with a failing status while the summary stays the last line
extern "C" void tb_mul_exit(int code) {
  std::fflush(stdout);
  std::exit(code);
}
