// ============================================================================
// svr_cov_fatal.cpp : fatal handler that keeps the coverage data
// ============================================================================
// Built into coverage runs with -DVL_USER_FATAL. The default handler exits
// without writing coverage, so a failing test would leave no data file.

#include <cstdlib>

#include "verilated.h"
#include "verilated_cov.h"

void vl_fatal(const char* filename, int linenum, const char* hier, const char* msg) {
  (void)hier;
  VerilatedContext* const contextp = Verilated::threadContextp();
  contextp->gotError(true);
  contextp->gotFinish(true);
  if (filename && filename[0]) {
    VL_PRINTF("%%Error: %s:%d: %s\n", filename, linenum, msg);
  } else {
    VL_PRINTF("%%Error: %s\n", msg);
  }
  Verilated::runFlushCallbacks();

  contextp->coveragep()->write();

  VL_PRINTF("Aborting...\n");
  Verilated::runFlushCallbacks();
  Verilated::runExitCallbacks();
  std::exit(1);
}
