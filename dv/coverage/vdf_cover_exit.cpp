#include "verilated.h"
#include "verilated_cov.h"

#define VDF_JOIN(prefix, name) prefix##name
#define VDF_SYMBOL(prefix, name) VDF_JOIN(prefix, name)

// The testbenches leave through std::exit, which skips the coverage write of the generated
// main, so the coverage build links with --wrap on their exit function and writes the data here.
extern "C" void VDF_SYMBOL(__real_, VDF_COVER_EXIT)(int code);

extern "C" void VDF_SYMBOL(__wrap_, VDF_COVER_EXIT)(int code) {
  Verilated::threadContextp()->coveragep()->write();
  VDF_SYMBOL(__real_, VDF_COVER_EXIT)(code);
}
