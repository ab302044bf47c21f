#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// one file per model, because a testbench can build several models in one run
extern "C" void nsy_cover_write() {
  static int count = 0;
  const char* base = std::getenv("NSY_COVER_FILE");
  std::string name = std::string(base ? base : "coverage") + "." + std::to_string(getpid()) + "." +
                     std::to_string(count++) + ".dat";
  Verilated::threadContextp()->coveragep()->write(name.c_str());

  // The points stay registered after their model is deleted, and a later write
  // reads the freed counters, so they are cleared once written.
  Verilated::threadContextp()->coveragep()->clear();
}
