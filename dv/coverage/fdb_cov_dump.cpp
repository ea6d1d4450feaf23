// ============================================================================
// fdb_cov_dump.cpp : writes the model's coverage at the end of a run
// ============================================================================

#include <cstdlib>

#include "verilated.h"
#include "verilated_cov.h"

// The file name comes from the environment because a testbench that builds
// its own context does not pass the command line to it.
extern "C" void fdb_cov_write() {
  const char* file = std::getenv("FDB_COVERAGE_FILE");
  Verilated::threadContextp()->coveragep()->write(file ? file : "coverage.dat");
}
