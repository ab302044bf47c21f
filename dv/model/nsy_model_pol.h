#pragma once

#include <array>
#include <cstdint>
#include <deque>

#include "nsy_model_beats.h"

namespace nsy_model {

struct PolCfg {
  uint8_t acc_log2 = 5;
  uint8_t acc_stride = 0;
  uint8_t lpf_shift = 0;
  uint16_t alpha_min = 0;
};

struct PolCtl {
  bool flush = false;
  bool freeze = false;
};

struct PolSts {
  uint16_t alpha = 0;
  uint16_t phi = 0;
  bool phi_frozen = false;
  bool lag_valid = false;
  int32_t lag_re = 0;
  int32_t lag_im = 0;
};

class Pol {
 public:
  static constexpr unsigned LATENCY = 3;
  static constexpr unsigned HISTORY = 8;
  static constexpr long FILTER_DELAY = 7;
  static constexpr long NORM_DELAY = 5;
  static constexpr long APPLY_DELAY = 30;
  static constexpr int64_t CORDIC_GAIN_INVERSE = 19898;
  static constexpr std::array<int32_t, 16> ATAN = {
      131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5};

  struct Weights {
    int32_t wx = 32767;
    int32_t wyr = 0;
    int32_t wyi = 0;
    uint16_t alpha = 0;
  };

  Pol() { reset(); }

  // state after reset or flush
  void reset();

  // one accepted beat with the controls of its cycle, true when output beat n-2 follows
  bool step(const SmpBeat& in, Mode mode, const PolCfg& cfg, const PolCtl& ctl, const Fade& fade,
            SmpBeat& out);

  PolSts status() const { return status_; }
  PolSts idle_status() const {
    PolSts sts = status_;
    sts.lag_valid = false;
    return sts;
  }

  static int32_t sine(uint16_t phase);
  static int32_t cosine(uint16_t phase) { return sine(static_cast<uint16_t>(phase + 16384)); }
  static Weights weights(uint16_t theta, uint16_t phi);
  // vectoring cordic, returns the 20-bit angle and x after 16 iterations
  static void cordic(int64_t x0, int64_t y0, uint32_t& angle, int64_t& magnitude);

  uint16_t theta() const { return theta_; }
  uint16_t phi() const { return phi_; }
  long estimates() const { return estimates_; }
  long restores() const { return restores_; }
  long frozen_estimates() const { return frozen_estimates_; }
  // min(alpha_n, beta_n) of the newest estimate
  uint16_t last_weaker() const { return last_weaker_; }

 private:
  struct Entry {
    std::array<int64_t, 4> filter{};
    uint16_t theta = 0;
    uint16_t phi = 0;
    bool frozen = false;
    uint16_t tag = 0;
  };

  struct Window {
    bool started = false;
    std::array<int64_t, 4> sums{};
    bool masked = false;
    bool discarded = false;
  };

  struct Estimate {
    long last = 0;
    uint16_t tag = 0;
    std::array<int64_t, 4> sums{};
    bool discarded = false;
    uint16_t theta = 0;
    uint16_t phi = 0;
    bool frozen = false;
    uint8_t lpf_shift = 0;
  };

  struct Lag {
    long beat = 0;
    int64_t re = 0;
    int64_t im = 0;
    bool faded = false;
  };

  long beat_ = 0;
  std::deque<SmpBeat> inputs_;
  std::deque<std::array<int64_t, 4>> beat_sums_;
  std::deque<std::pair<uint16_t, uint16_t>> applied_;
  Window window_;
  std::deque<Estimate> estimates_pending_;
  std::array<int64_t, 4> filter_{};
  uint16_t theta_ = 0;
  uint16_t phi_ = 0;
  bool frozen_ = false;
  std::deque<Entry> history_;
  bool previous_active_ = false;
  bool load_pending_ = false;
  bool load_entry_ = false;
  Entry load_value_;
  Cplx lag_previous_{};
  std::deque<Lag> lags_;
  std::array<int64_t, 2> lag_sums_{};
  bool lag_faded_ = false;
  std::deque<Lag> lag_results_;
  PolSts status_;
  long estimates_ = 0;
  long restores_ = 0;
  long frozen_estimates_ = 0;
  uint16_t last_weaker_ = 0;
};

}  // namespace nsy_model
