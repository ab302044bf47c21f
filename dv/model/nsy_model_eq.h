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
  bool dd_active = false;
  uint8_t dd_step = 0;
};

// carrier phase pulses of one cycle from nsy_cfe and nsy_cpe
struct EqPhaseIn {
  bool cfe_valid = false;
  uint16_t cfe_phase = 0;
  uint16_t cfe_step = 0;
  bool cpe_valid = false;
  std::array<uint16_t, STREAMS> cpe_phase{};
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
  static constexpr unsigned CFE_AGE = 15;
  static constexpr unsigned CPE_AGE = 33;
  static constexpr unsigned PULSES_KEPT = 8;
  static constexpr unsigned HOLD_LOAD = 49;
  static constexpr unsigned STATUS_DELAY = 7;
  static constexpr unsigned PHASE_W = 24;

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

  // carrier phase pulses, once per clock cycle after any step of that cycle, so a pulse
  // is only looked up from the next cycle on
  void phase_cycle(const EqPhaseIn& phase, bool flushed);

  // llr_eq_snr of the cycle, ahead of a step in that cycle
  void set_snr(uint16_t snr) { snr_ = snr; }

  EqSts status() const;
  const TapSet& taps() const { return taps_; }
  long beats() const { return beat_; }
  long saturations() const { return saturations_; }
  long dd_updates() const { return dd_updates_; }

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

  // a DD window waiting for its carrier phases
  struct DdWindow {
    long j = 0;
    bool dp = false;
    bool qpsk = false;
    unsigned lane = 0;
    unsigned step = 0;
    bool exists = false;
    std::array<Cplx, STREAMS> y{};
    std::array<unsigned, STREAMS> stream{};
    std::array<unsigned, STREAMS> position{};
    std::array<Cplx, WINDOW> wx{};
    std::array<Cplx, WINDOW> wy{};
    bool cfe_found = false;
    uint16_t cfe_phase = 0;
    uint16_t cfe_step = 0;
  };

  struct Pulse {
    long index = 0;
    uint16_t phase = 0;
    uint16_t step = 0;
    std::array<uint16_t, STREAMS> streams{};
  };

  // every window, for the residual phase load with beat j+4
  struct WindowRecord {
    long j = 0;
    bool dd = false;
    std::array<unsigned, STREAMS> stream{};
  };

  // a residual phase adaptation with beat j+7
  struct Adaptation {
    long beat = 0;
    bool dp = false;
    bool qpsk = false;
    std::array<int64_t, STREAMS> zr{};
    std::array<int64_t, STREAMS> zi{};
  };

  struct StatusEvent {
    long beat = 0;
    bool active = false;
    bool dd = false;
    uint8_t step = 0;
  };

  void apply_updates(const EqCtl& ctl);
  void queue_update(const Update& update);
  void add_status(const StatusEvent& event);
  Update gradient_update(long j, bool dp, unsigned lane, unsigned step, const std::array<Cplx, WINDOW>& wx,
                         const std::array<Cplx, WINDOW>& wy, const int64_t (&er)[2], const int64_t (&ei)[2]) const;
  void finish_dd(DdWindow& window);
  void track_phase();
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

  // decision-directed setting
  uint16_t snr_ = 0;
  long dd_updates_ = 0;
  unsigned hold_ = 0;
  std::deque<DdWindow> dd_windows_;
  std::deque<Pulse> cfe_pulses_;
  std::deque<Pulse> cpe_pulses_;
  long cfe_count_ = 0;
  long cpe_count_ = 0;
  std::deque<StatusEvent> status_events_;
  std::deque<WindowRecord> window_records_;
  std::deque<Adaptation> adaptations_;
  std::array<uint32_t, STREAMS> psi_{};
  std::array<int32_t, STREAMS> drift_{};
  bool dd_active_ = false;
  uint8_t dd_step_ = 0;
};

}  // namespace nsy_model
