#pragma once

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <functional>
#include <memory>
#include <random>

#include "Vnsy_top.h"
#include "nsy_tb_apb.h"
#include "nsy_tb_context.h"
#include "verilated.h"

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
  int finish() const {
    std::printf("%d passed, %d failed\n", passed, failed);
    return failed == 0 && passed > 0 ? 0 : 1;
  }
};

// clock, reset and the output stream rules around nsy_top
class Bench {
 public:
  explicit Bench(uint64_t seed, bool fatal_assertions = true)
      : context_(nsy_tb::make_context()), rng_(seed), top_(new Vnsy_top(context_.get())),
        apb_(*top_, [this] { tick(); }) {
    nsy_tb::check_initial_state(*top_, top_->adc_data, "adc_data");
    context_->fatalOnError(fatal_assertions);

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

  // the chain test supplies converter words and looks at every cycle before the edge
  void set_driver(std::function<void()> driver) { driver_ = std::move(driver); }
  void set_monitor(std::function<void()> monitor) { monitor_ = std::move(monitor); }

  void tick() {
    top_->clk = 0;
    top_->time_in = cycle_;
    if (driver_) {
      driver_();
    } else if (traffic_) {
      top_->adc_valid = rng_() & 1;
      for (int word = 0; word < 16; ++word) top_->adc_data[word] = static_cast<uint32_t>(rng_());
      top_->m_axis_tready = (rng_() % 4) != 0;
    }
    top_->eval();
    axis_check();
    if (monitor_) monitor_();
    top_->clk = 1;
    top_->eval();
    if (context_->gotError()) {
      ++assertion_failures_;
      context_->gotError(false);
    }
    ++cycle_;
    context_->timeInc(1);
  }

  int axis_errors() const { return axis_errors_; }
  int quiet_failures() const { return quiet_failures_; }
  int assertion_failures() const { return assertion_failures_; }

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

  std::unique_ptr<VerilatedContext> context_;
  std::mt19937_64 rng_;
  std::unique_ptr<Vnsy_top> top_;
  ApbMaster<Vnsy_top> apb_;
  std::function<void()> driver_;
  std::function<void()> monitor_;
  uint64_t cycle_ = 0;
  bool traffic_ = false;
  bool held_ = false;
  bool last_tlast_ = false;
  uint64_t last_tuser_ = 0;
  uint32_t last_tdata_[6] = {};
  int axis_errors_ = 0;
  int quiet_failures_ = 0;
  int assertion_failures_ = 0;
};
