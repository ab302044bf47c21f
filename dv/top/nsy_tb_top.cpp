#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>

#include "nsy_regs.h"
#include "nsy_tb_bench.h"

int run_chain(uint64_t seed);
int run_ber(int argc, char** argv);
int run_range(int argc, char** argv);

namespace {

bool writable(const nsy_reg_info_t& reg) { return reg.access == NSY_ACCESS_RW; }

void check_reset_values(Bench& bench, Score& score, const char* when) {
  for (int index = 0; index < NSY_REG_COUNT; ++index) {
    const nsy_reg_info_t& reg = nsy_reg_table[index];
    if (reg.reg_class == NSY_CLASS_STATUS || reg.access == NSY_ACCESS_WO) continue;
    uint32_t value = 0;
    bool ok = bench.apb().read(reg.offset, value);
    char what[160];
    std::snprintf(what, sizeof(what), "%s: %s reads 0x%08x, reset value 0x%08x", when, reg.name, value,
                  reg.reset);
    score.check(ok && value == reg.reset, what);
  }
}

void hold_reset(Bench& bench, Score& score, int cycles) {
  bench.top().rst_n = 0;
  for (int cycle = 0; cycle < cycles; ++cycle) {
    bench.expect_quiet(score);
    bench.tick();
  }
  bench.expect_quiet(score);
}

// first access after the synchronized reset is released
void first_access(Bench& bench, Score& score) {
  Vnsy_top& top = bench.top();
  top.rst_n = 1;
  top.adc_valid = 1;
  uint32_t id = 0;
  bool ok = bench.apb().read(NSY_ID_OFFSET, id);
  top.adc_valid = 0;
  score.check(ok && id == NSY_BLOCK_ID, "APB read of ID started with the reset release");
  score.check(!bench.apb().timed_out(), "APB read after reset completes");
}

int run_reset(uint64_t seed) {
  Score score;
  Bench bench(seed);
  std::mt19937 rng(static_cast<uint32_t>(seed));

  // cold reset, nothing accepted inside it
  bench.top().psel = 1;
  hold_reset(bench, score, 8);
  bench.apb().idle();
  first_access(bench, score);
  check_reset_values(bench, score, "after power-on reset");

  // unmapped and reserved addresses fail
  uint32_t value = 0;
  score.check(!bench.apb().read(NSY_SHADOW_BASE, value) && value == 0, "read of a reserved address fails");
  value = 0x12345678u;
  score.check(!bench.apb().write(NSY_CAPTURE_RAM_BASE + 4, value), "write to a reserved address fails");
  value = 0;
  score.check(!bench.apb().write(NSY_ID_OFFSET, value), "write to ID fails");

  // every rw register holds what is written, masked to its fields
  uint32_t written[NSY_REG_COUNT] = {};
  for (int index = 0; index < NSY_REG_COUNT; ++index) {
    const nsy_reg_info_t& reg = nsy_reg_table[index];
    if (!writable(reg)) continue;
    written[index] = rng();
    score.check(bench.apb().write(reg.offset, written[index]), reg.name);
  }
  for (int index = 0; index < NSY_REG_COUNT; ++index) {
    const nsy_reg_info_t& reg = nsy_reg_table[index];
    if (!writable(reg)) continue;
    uint32_t read_back = 0;
    bench.apb().read(reg.offset, read_back);
    char what[160];
    std::snprintf(what, sizeof(what), "%s reads 0x%08x after writing 0x%08x", reg.name, read_back, written[index]);
    score.check(read_back == (written[index] & reg.mask), what);
  }

  // restore reset values, then converter traffic with backpressure
  hold_reset(bench, score, 4);
  first_access(bench, score);
  bench.drive_traffic(true);
  for (int cycle = 0; cycle < 4000; ++cycle) bench.tick();

  // reset in the middle of traffic, asserted between clock edges
  bench.top().clk = 0;
  bench.top().rst_n = 0;
  bench.top().eval();
  bench.expect_quiet(score);
  hold_reset(bench, score, 6);
  bench.drive_traffic(false);
  bench.top().m_axis_tready = 1;
  first_access(bench, score);
  check_reset_values(bench, score, "after reset in traffic");
  bench.drive_traffic(true);
  for (int cycle = 0; cycle < 2000; ++cycle) bench.tick();

  score.check(bench.axis_errors() == 0, "AXI4-Stream beats stay stable while stalled");
  score.check(bench.quiet_failures() == 0, "no output is active in reset");
  std::printf("%d passed, %d failed\n", score.passed, score.failed);
  return score.failed ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test = argc > 1 ? argv[1] : "reset";
  uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  if (test == "reset") return run_reset(seed);
  if (test == "chain") return run_chain(seed);
  if (test == "ber") return run_ber(argc, argv);
  if (test.rfind("range-", 0) == 0) return run_range(argc, argv);
  std::printf("unknown test %s\n0 passed, 1 failed\n", test.c_str());
  return 1;
}
