// =============================================================================
// coverage_dump.cpp : coverage data file of every model, at teardown
// =============================================================================

#include "verilated.h"
#include "verilated_cov.h"

#include <errno.h>
#include <unistd.h>

#include <atomic>
#include <cstdlib>
#include <string>

// The coverage build links with --wrap on the symbol-table destructor, so the
// data of each model is written while its context is still alive. The test
// harnesses stay unchanged, and a process that dies before teardown leaves no
// file, which the report counts as missing.
extern "C" void __real__ZN13VerilatedSymsD2Ev(VerilatedSyms* symbols);

namespace {

std::atomic<int> dump_count{0};

void dump(VerilatedSyms* symbols) {
  const char* folder = std::getenv("PRI_COVERAGE_DIR");
  if (folder == nullptr || *folder == '\0') return;
  VerilatedContext* context = symbols->_vm_contextp__;
  const std::string name = std::string(folder) + "/" + program_invocation_short_name + "-" +
                           std::to_string(getpid()) + "-" + std::to_string(dump_count++) + ".dat";
  context->coveragep()->write(name);

  // Points of the next model in this context start afresh
  context->coveragep()->clear();
}

}  // namespace

extern "C" void __wrap__ZN13VerilatedSymsD2Ev(VerilatedSyms* symbols) {
  dump(symbols);
  __real__ZN13VerilatedSymsD2Ev(symbols);
}
