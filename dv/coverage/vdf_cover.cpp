#include "verilated.h"
#include "verilated_cov.h"

// Only the first release of reset zeroes the counters, because the blocks evaluated on the random
// state before it would count arms that operation never reaches. Later resets are operation.
extern "C" void vdf_cover_zero() {
  static bool zeroed = false;
  if (!zeroed) {
    Verilated::threadContextp()->coveragep()->zero();
    zeroed = true;
  }
}

#ifdef VDF_COVER_EXIT
#define VDF_JOIN(prefix, name) prefix##name
#define VDF_SYMBOL(prefix, name) VDF_JOIN(prefix, name)

// The testbenches leave through std::exit, which skips the coverage write of the generated
// main, so the build links with --wrap on their exit function and writes the data here. Runs
// without a coverage file, such as make accuracy, write nothing.
extern "C" void VDF_SYMBOL(__real_, VDF_COVER_EXIT)(int code);

extern "C" void VDF_SYMBOL(__wrap_, VDF_COVER_EXIT)(int code) {
  VerilatedContext* context = Verilated::threadContextp();
  if (context->commandArgsPlusMatch("verilator+coverage+file+")[0] != '\0') context->coveragep()->write();
  VDF_SYMBOL(__real_, VDF_COVER_EXIT)(code);
}
#endif
