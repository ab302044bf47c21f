#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>

#include "Vnsy_top.h"
#include "nsy_regs.h"
#include "nsy_tb_apb.h"
#include "verilated.h"

namespace {

struct Score {
  int passed = 0;
  int failed = 0;
  void check(bool ok, const char* what) {
    if (ok) {
      ++passed;
    } else {
      ++failed;
      std::printf("FAIL: %s\n", what);
    }
  }
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed), top_(new Vnsy_top(&context_)), apb_(*top_, [this] { tick(); }) {
    // power-on reset, a falling edge before the first clock edge
    top_->clk = 0;
    top_->rst_n = 1;
    top_->adc_valid = 0;
    top_->m_axis_tready = 0;
    top_->time_in = 0;
    apb_.idle();
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  Vnsy_top& top() { return *top_; }
  ApbMaster<Vnsy_top>& apb() { return apb_; }
  uint64_t cycle() const { return cycle_; }

  // output checks applied in every cycle
  void expect_quiet(Score& score) {
    top_->eval();
    if (top_->pready || top_->m_axis_tvalid || top_->irq || top_->stamp_valid || top_->freq_report_valid) {
      score.check(false, "an output is active while in reset");
      quiet_failures_++;
    }
  }

  void drive_traffic(bool on) { traffic_ = on; }

  void tick() {
    top_->clk = 0;
    top_->time_in = cycle_;
    if (traffic_) {
      top_->adc_valid = rng_() & 1;
      for (int word = 0; word < 16; ++word) top_->adc_data[word] = static_cast<uint32_t>(rng_());
      top_->m_axis_tready = (rng_() % 4) != 0;
    }
    top_->eval();
    axis_check();
    top_->clk = 1;
    top_->eval();
    ++cycle_;
    context_.timeInc(1);
  }

  int axis_errors() const { return axis_errors_; }
  int quiet_failures() const { return quiet_failures_; }

 private:
  void axis_check() {
    if (held_) {
      bool same = top_->m_axis_tvalid && top_->m_axis_tlast == last_tlast_ && top_->m_axis_tuser == last_tuser_ &&
                  std::memcmp(top_->m_axis_tdata.data(), last_tdata_, sizeof(last_tdata_)) == 0;
      if (!same && top_->rst_n) {
        ++axis_errors_;
        std::printf("FAIL: AXI4-Stream beat changed while stalled at cycle %llu\n",
                    static_cast<unsigned long long>(cycle_));
      }
    }
    held_ = top_->m_axis_tvalid && !top_->m_axis_tready && top_->rst_n;
    last_tlast_ = top_->m_axis_tlast;
    last_tuser_ = top_->m_axis_tuser;
    std::memcpy(last_tdata_, top_->m_axis_tdata.data(), sizeof(last_tdata_));
  }

  VerilatedContext context_;
  std::mt19937_64 rng_;
  std::unique_ptr<Vnsy_top> top_;
  ApbMaster<Vnsy_top> apb_;
  uint64_t cycle_ = 0;
  bool traffic_ = false;
  bool held_ = false;
  bool last_tlast_ = false;
  uint64_t last_tuser_ = 0;
  uint32_t last_tdata_[6] = {};
  int axis_errors_ = 0;
  int quiet_failures_ = 0;
};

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
  std::printf("unknown test %s\n0 passed, 1 failed\n", test.c_str());
  return 1;
}
