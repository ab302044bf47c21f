#pragma once

#include <cstddef>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>

#include "verilated.h"

namespace nsy_tb {

struct Arguments {
  int count = 0;
  const char** values = nullptr;
};

inline Arguments& arguments() {
  static Arguments kept;
  return kept;
}

// main hands its arguments here in place of Verilated::commandArgs
inline void keep_arguments(int argc, char** argv) {
  arguments() = {argc, const_cast<const char**>(argv)};
  Verilated::commandArgs(argc, argv);
}

// Verilated::commandArgs reaches the default context only, and a model draws its
// initial values in its constructor from the newest context. Every context of a
// bench is made here and takes the arguments before its model is built.
inline std::unique_ptr<VerilatedContext> make_context() {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(arguments().count, arguments().values);
  return context;
}

// last +verilator+rand+reset+<mode> on the command line, read apart from any context
inline int rand_reset_mode() {
  static const char prefix[] = "+verilator+rand+reset+";
  int mode = 0;
  for (int index = 1; index < arguments().count; ++index) {
    const char* argument = arguments().values[index];
    if (std::strncmp(argument, prefix, sizeof(prefix) - 1) == 0) mode = std::atoi(argument + sizeof(prefix) - 1);
  }
  return mode;
}

// An input that the bench has not driven yet still holds the value drawn in the
// model constructor, like every flop. It must read zero with mode 0 and not zero
// with mode 1 (ones) or 2 (random). A bench whose model missed the arguments
// stops here with a failed check.
inline void check_initial_words(const VerilatedModel& model, const uint32_t* words, std::size_t count,
                                const char* name) {
  const int mode = rand_reset_mode();
  bool zero = true;
  for (std::size_t index = 0; index < count; ++index) zero = zero && words[index] == 0;
  if (zero != (mode == 0)) {
    std::printf("FAIL initial state: %s of the new model reads 0x%08x with +verilator+rand+reset+%d (context %d)\n",
                name, words[0], mode, model.contextp()->randReset());
    std::printf("0 passed, 1 failed\n");
    std::fflush(stdout);
    std::exit(1);
  }
  static bool reported = false;
  if (!reported) {
    std::printf("initial state: +verilator+rand+reset+%d, seed %d, %s 0x%08x before it is driven\n", mode,
                model.contextp()->randSeed(), name, words[0]);
    reported = true;
  }
}

template <std::size_t Words>
void check_initial_state(const VerilatedModel& model, const VlWide<Words>& input, const char* name) {
  check_initial_words(model, input.m_storage, Words, name);
}

inline void check_initial_state(const VerilatedModel& model, uint64_t input, const char* name) {
  const uint32_t words[2] = {static_cast<uint32_t>(input), static_cast<uint32_t>(input >> 32)};
  check_initial_words(model, words, 2, name);
}

// Reset held low from the first evaluation makes no falling edge, and the flops
// with an asynchronous reset would keep their drawn values up to the first clock
// edge. The power-on reset therefore rises and then falls before any clock edge.
template <class Model>
void power_on_reset(Model& model) {
  model.clk = 0;
  model.rst_n = 1;
  model.eval();
  model.rst_n = 0;
  model.eval();
}

}  // namespace nsy_tb
