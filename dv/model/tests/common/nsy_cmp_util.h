#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <utility>

#include "nsy_model_beats.h"

namespace nsy_cmp {

// pass and fail tally with the closing line every test prints
class Tally {
 public:
  void pass() { ++passed_; }

  void fail(const std::string& message) {
    ++failed_;
    std::printf("FAIL %s\n", message.c_str());
  }

  void check(bool ok, const std::string& message) {
    if (ok) {
      pass();
    } else {
      fail(message);
    }
  }

  int finish() const {
    std::printf("%d passed, %d failed\n", passed_, failed_);
    return failed_ == 0 && passed_ > 0 ? 0 : 1;
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

 private:
  int passed_ = 0;
  int failed_ = 0;
};

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}

  uint64_t bits(unsigned width) {
    const uint64_t value = engine_();
    return width >= 64 ? value : value & ((uint64_t{1} << width) - 1);
  }

  int64_t range(int64_t low, int64_t high) {
    return low + static_cast<int64_t>(engine_() % static_cast<uint64_t>(high - low + 1));
  }

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(engine_); }

  double normal() { return std::normal_distribution<double>(0.0, 1.0)(engine_); }

 private:
  std::mt19937_64 engine_;
};

// in-order beat comparison that stops at the first mismatch
template <class Beat>
class Scoreboard {
 public:
  explicit Scoreboard(std::string name) : name_(std::move(name)) {}

  void expect(const Beat& beat) { expected_.push_back(beat); }

  void seen(const Beat& beat) {
    if (!error_.empty()) return;
    if (expected_.empty()) {
      error_ = "beat " + std::to_string(count_) + " from the rtl but none from the model";
      return;
    }
    const std::string diff = nsy_model::first_diff(expected_.front(), beat);
    if (!diff.empty()) error_ = "beat " + std::to_string(count_) + " field " + diff;
    expected_.pop_front();
    ++count_;
  }

  // outputs still owed by the rtl at the end are a failure unless allowed
  void finish(Tally& tally, std::size_t allowed_pending = 0) {
    if (error_.empty() && expected_.size() > allowed_pending) {
      error_ = std::to_string(expected_.size()) + " model beats never seen from the rtl after " +
               std::to_string(count_) + " beats";
    }
    if (error_.empty() && count_ == 0) error_ = "no beats compared";
    if (error_.empty()) {
      std::printf("ok   %s: %ld beats\n", name_.c_str(), count_);
      tally.pass();
    } else {
      tally.fail(name_ + ": " + error_);
    }
  }

  // a failure found outside the beat comparison, such as valid timing or status
  void error(const std::string& message) {
    if (error_.empty()) error_ = message;
  }

  bool failed() const { return !error_.empty(); }
  long count() const { return count_; }
  std::size_t pending() const { return expected_.size(); }

 private:
  std::string name_;
  std::deque<Beat> expected_;
  std::string error_;
  long count_ = 0;
};

// a side check, such as a status word, that keeps its first failure
class FirstError {
 public:
  explicit FirstError(std::string name) : name_(std::move(name)) {}

  void error(const std::string& message) {
    if (error_.empty()) error_ = message;
  }

  void compared() { ++count_; }

  void finish(Tally& tally) {
    if (error_.empty() && count_ == 0) error_ = "nothing compared";
    if (error_.empty()) {
      std::printf("ok   %s: %ld cycles\n", name_.c_str(), count_);
      tally.pass();
    } else {
      tally.fail(name_ + ": " + error_);
    }
  }

  bool failed() const { return !error_.empty(); }

 private:
  std::string name_;
  std::string error_;
  long count_ = 0;
};

template <class Top>
inline void tick(Top& top) {
  top.clk = 0;
  top.eval();
  top.clk = 1;
  top.eval();
}

}  // namespace nsy_cmp
