#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// one file per model, because a testbench can build several models in one run
extern "C" void nsy_cover_write() {
  static int count = 0;

  // Take the context of the model that runs this final block. The thread context
  // can belong to another model, or to one already deleted.
  const auto* scope = static_cast<const VerilatedScope*>(svGetScope());
  if (scope == nullptr) {
    std::fprintf(stderr, "cover: no DPI scope in the final block, so no coverage is written\n");
    std::exit(1);
  }
  VerilatedCovContext* coverage = scope->contextp()->coveragep();

  const char* base = std::getenv("NSY_COVER_FILE");
  std::string name = std::string(base ? base : "coverage") + "." + std::to_string(getpid()) + "." +
                     std::to_string(count++) + ".dat";
  coverage->write(name.c_str());

  // The points stay registered after their model is deleted, and a later write
  // reads the freed counters, so they are cleared once written.
  coverage->clear();
}
