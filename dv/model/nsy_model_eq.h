#pragma once

#include <array>
#include <cstdint>
#include <deque>

#include "nsy_model_beats.h"

namespace nsy_model {

struct EqCfg {
  uint8_t cma_step = 0;
  uint8_t cma_decim = 0;
  uint8_t cma_lane = 0;
  uint8_t dd_step = 0;
  uint8_t dd_decim = 0;
};

struct EqCtl {
  bool flush = false;
  bool cma_en = false;
  bool dd_en = false;
  bool freeze = false;
  bool ortho = false;
};

struct EqSts {
  uint16_t dispersion = 0;
  bool dispersion_valid = false;
};

class Eq {
 public:
  static constexpr unsigned TAPS = 7;
  static constexpr unsigned FILTERS = 4;
  static constexpr unsigned WINDOW = 21;
  static constexpr unsigned OUTPUT_LATENCY = 6;
  static constexpr unsigned UPDATE_DELAY = 10;
  static constexpr unsigned DISPERSION_DELAY = 9;
  static constexpr unsigned COEF_SHIFT = 12;
  static constexpr unsigned SUM_SHIFT = 9;
  static constexpr unsigned MAP_BEATS = 5;
  static constexpr int64_t R2 = 65536;
  static constexpr int32_t UNITY = 1 << 21;
  static constexpr unsigned ACC_W = 24;

  enum Filter { HXX = 0, HXY = 1, HYX = 2, HYY = 3 };

  struct Acc {
    int32_t re = 0;
    int32_t im = 0;
  };
  using TapSet = std::array<std::array<Acc, TAPS>, FILTERS>;

  Eq() { reset(); }

  // state after reset, and after a flush, which keeps only the request edge detector
  void reset();
  void flush();

  // one accepted beat with the controls of its cycle, true when output beat n-6 follows
  bool step(const T2Beat& in, Mode mode, const EqCfg& cfg, const EqCtl& ctl, const Fade& fade,
            SymBeat& out);

  // map request port, once per clock cycle after any step of that cycle, with whether that
  // cycle accepted a beat or flushed
  void map_cycle(const EqMap& request, bool accepted, bool flushed);

  EqSts status() const;
  const TapSet& taps() const { return taps_; }
  long beats() const { return beat_; }
  long saturations() const { return saturations_; }

 private:
  struct Update {
    long apply_beat = 0;
    bool x_row = false;
    bool y_row = false;
    std::array<std::array<Acc, TAPS>, FILTERS> delta{};
  };

  struct Sample {
    long apply_beat = 0;
    uint32_t value = 0;
  };

  struct Window {
    bool dp = false;
    std::array<Cplx, SYM_PER_BEAT> a{};
    std::array<Cplx, SYM_PER_BEAT> b{};
  };

  struct Flags {
    bool fade = false;
    bool slip = false;
    SymSide side;
  };

  void apply_updates(const EqCtl& ctl);
  Window compute_window(const std::array<Cplx, WINDOW>& wx, const std::array<Cplx, WINDOW>& wy,
                        bool dp) const;

  TapSet taps_{};
  long beat_ = 0;
  std::array<std::array<Cplx, T2_PER_BEAT>, 3> x_history_{};
  std::array<std::array<Cplx, T2_PER_BEAT>, 3> y_history_{};
  std::deque<Flags> flags_;
  std::deque<Update> updates_;
  std::deque<Sample> samples_;
  std::deque<Window> windows_;
  std::array<Cplx, 2> a_prev_{};
  std::array<Cplx, 2> b_prev_{};
  EqMap map_{};
  bool request_previous_ = false;
  bool request_pending_ = false;
  unsigned request_remaining_ = 0;
  EqMap request_{};
  std::deque<bool> accepted_history_;
  uint32_t dispersion_ = 0;
  long saturations_ = 0;
  unsigned dispersion_count_ = 0;
};

}  // namespace nsy_model
