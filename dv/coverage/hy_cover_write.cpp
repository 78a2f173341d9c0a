// ============================================================================
// hy_cover_write.cpp : coverage file write at the end of a run
// ============================================================================

#include "verilated.h"
#include "verilated_cov.h"

// Called from the final block of the cover point checker. The file name is
// the one given by +verilator+coverage+file+.
extern "C" void hy_cover_write() {
  Verilated::threadContextp()->coveragep()->write();
}
