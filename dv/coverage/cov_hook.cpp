// =============================================================================
// cov_hook.cpp : coverage dump at the end of final()
// =============================================================================

// Linked into the coverage builds only, with the linker's --wrap on the two
// symbols below (see coverage.mk). Every harness calls final() on its model,
// and the generated final() clears the context's executingFinal flag as its
// last step, so that is where the counters are written, while the model and
// its counters still exist. Harness calls of write() are dropped, because
// they would land in the working directory and count the same run twice.

#include "verilated.h"
#include "verilated_cov.h"

#include <atomic>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <unistd.h>

extern "C" {
void __real__ZN16VerilatedContext14executingFinalEb(VerilatedContext* context, bool flag);
void __real__ZN19VerilatedCovContext5writeERKNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEEE(
    VerilatedCovContext* coverage, const std::string& filename);
}

namespace {

std::atomic<int> dump_count{0};

void dump(VerilatedContext* context) {
  const char* directory = std::getenv("LZP_COVERAGE_DIR");
  if (!directory || !*directory) {
    std::fprintf(stderr, "coverage: LZP_COVERAGE_DIR not set, nothing written\n");
    return;
  }
  std::string path = std::string(directory) + "/" + std::to_string(getpid()) + "_" +
                     std::to_string(dump_count++) + ".dat";
  __real__ZN19VerilatedCovContext5writeERKNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEEE(
      context->coveragep(), path);
}

}  // namespace

extern "C" {

void __wrap__ZN16VerilatedContext14executingFinalEb(VerilatedContext* context, bool flag) {
  __real__ZN16VerilatedContext14executingFinalEb(context, flag);
  if (!flag) dump(context);
}

void __wrap__ZN19VerilatedCovContext5writeERKNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEEE(
    VerilatedCovContext*, const std::string&) {}
}
