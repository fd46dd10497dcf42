// Coverage data on exit

#include <cstdlib>

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void __real_exit(int status);

// The reference model ends every test with exit(), which skips the write at the end of
// the generated main. The link wraps exit() so the counts are written first.
extern "C" void __wrap_exit(int status) {
  static bool written = false;
  if (!written) {
    written = true;
    VerilatedContext* contextp = Verilated::threadContextp();
    contextp->coveragep()->forcePerInstance(true);
    contextp->coveragep()->write();
  }
  __real_exit(status);
}
