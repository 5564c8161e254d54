// Coverage database save

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// Write to the file named by +verilator+coverage+file+
extern "C" void msf_cover_save_db() {
  VerilatedContext* context = Verilated::threadContextp();
  context->coveragep()->write();
  VL_PRINTF("coverage: saved %s\n", context->coveragep()->defaultFilename().c_str());
}
