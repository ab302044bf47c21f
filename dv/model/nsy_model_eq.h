#pragma once

#include <array>
#include <cstdint>
#include <cstdlib>
#include <deque>

#include "nsy_model_beats.h"

namespace nsy_model {

struct EqCfg {
  uint8_t cma_step = 0;
  uint8_t cma_decim = 0;
  uint8_t cma_lane = 0;
  uint8_t dd_step = 0;
  uint8_t dd_decim = 0;
  bool dd_lms = false;
};

struct EqCtl {
  bool flush = false;
  bool cma_en = false;
  bool dd_en = false;
  bool freeze = false;
  bool ortho = false;
  bool dd_wait = false;
};

struct EqSts {
  uint16_t dispersion = 0;
  bool dispersion_valid = false;
  bool dd_active = false;
  uint8_t dd_step = 0;
  bool reload = false;
};

struct EqCfePhase {
  bool valid = false;
  uint16_t phase = 0;
  uint16_t step = 0;
};

struct EqCpePhase {
  bool valid = false;
  std::array<uint16_t, 2> phase{};
};

struct EqTapReq {
  bool snap = false;
  bool load = false;
  uint8_t write = 0;
  uint8_t index = 0;
  int32_t data_re = 0;
  int32_t data_im = 0;
};

struct EqTapRsp {
  bool load_pending = false;
  int32_t data_re = 0;
  int32_t data_im = 0;
};

class Eq {
 public:
  // loss budget only: the filter takes the whole tap accumulators and rounds its sums once
  void set_float(bool on) { float_form_ = on; }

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
  // start taps of hxx and hyy, as coefficients: the rrc transmit pulse at T/2 with unit
  // gain on a symbol centre
  static constexpr std::array<int32_t, TAPS> START = {-47, -18, 172, 295, 172, -18, -47};
  static constexpr unsigned ACC_W = 24;
  static constexpr unsigned ENTRIES = TAPS * FILTERS;
  static constexpr unsigned PULSES_KEPT = 8;
  static constexpr long CFE_AGE = 15;
  static constexpr long CPE_AGE = 33;
  static constexpr unsigned HOLD_BEATS = 49;
  static constexpr unsigned SETTLE_BEATS = 64;
  static constexpr unsigned BPSK_DP_UPDATE_DELAY = 11;
  static constexpr unsigned STAT_DELAY = 8;
  static constexpr unsigned DETECT_DELAY = 7;
  static constexpr unsigned STAT_W = 30;
  static constexpr unsigned DETECT_W = 28;
  static constexpr int64_t DETECT_LIMIT = int64_t{1} << 21;
  static constexpr unsigned ERROR_W = 15;
  static constexpr int64_t SEPARATION_LIMIT = int64_t{1} << 15;

  enum Filter { HXX = 0, HXY = 1, HYX = 2, HYY = 3 };

  struct Acc {
    int32_t re = 0;
    int32_t im = 0;
  };
  using TapSet = std::array<std::array<Acc, TAPS>, FILTERS>;

  Eq() { reset(); }

  // state after reset, and after a flush, which keeps the request edge detector, the snapshot
  // and the staging buffer
  void reset();
  void flush();

  // start of every clock cycle, before any step or flush of that cycle
  void cycle_begin(const EqTapReq& tap, uint16_t snr);

  // end of every clock cycle, after any step of that cycle
  void cycle_end(const EqCfePhase& cfe, const EqCpePhase& cpe, const EqTapReq& tap,
                 bool flushed);

  // one accepted beat with the controls of its cycle, true when output beat n-6 follows
  bool step(const T2Beat& in, Mode mode, const EqCfg& cfg, const EqCtl& ctl, const Fade& fade,
            SymBeat& out);

  // map request port, once per clock cycle after any step of that cycle, with whether that
  // cycle accepted a beat or flushed
  void map_cycle(const EqMap& request, bool accepted, bool flushed);

  // stream exchange mark of the output beat of the last step that emitted one
  bool exchange() const { return exchange_; }
  // y row reload mark of the same output beat
  bool reload_mark() const { return reload_mark_; }

  EqSts status() const;
  // the window entry read with the index of the cycle before, and the pending load now
  EqTapRsp tap_response() const;
  // the snapshot register entry, as the last snapshot command left it
  EqTapRsp snapshot_entry(unsigned index) const;
  const TapSet& taps() const { return taps_; }
  long beats() const { return beat_; }
  long saturations() const { return saturations_; }
  long detector_reloads() const { return detector_reloads_; }
  // |re| + |im| of the smoothed dp-bpsk lag-one statistic of a row
  int64_t statistic(unsigned row) const { return std::abs(stat_[row][0]) + std::abs(stat_[row][1]); }

 private:
  bool float_form_ = false;
  struct Update {
    long apply_beat = 0;
    long window = 0;
    bool x_row = false;
    bool y_row = false;
    bool dp_bpsk = false;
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

  // window controls and dd state carried from beat j+1 to beat j+7
  struct Adapt {
    long window = 0;
    bool dp = false;
    bool bpsk = false;
    bool enabled = false;
    bool dd = false;
    bool selected_update = false;
    bool clean = false;
    bool held = false;
    bool settling = false;
    bool refresh = false;
    unsigned lane = 0;
    unsigned step = 0;
    std::array<unsigned, 2> position{};
    std::array<unsigned, 2> stream{};
    std::array<Cplx, TAPS> wx{};
    std::array<Cplx, TAPS> wy{};
    std::array<Cplx, 2> y{};
    bool cfe_available = false;
    uint16_t cfe_phase = 0;
    uint16_t cfe_step = 0;
    bool dd_done = false;
    std::array<int64_t, 2> zr{};
    std::array<int64_t, 2> zi{};
  };

  using Rails = std::array<int64_t, 2>;

  // DP-BPSK window waiting for its separation term at beat j+6
  struct Separation {
    long form_beat = 0;
    Adapt adapt;
    std::array<int64_t, 2> er{};
    std::array<int64_t, 2> ei{};
    std::array<Rails, 2> lag{};
  };

  // lag-one statistic sample of both rows, or detector cross products, with their beat
  struct StatSample {
    long apply_beat = 0;
    std::array<Rails, 2> lag{};
  };
  struct DetectSample {
    long apply_beat = 0;
    std::array<Rails, 3> cross{};
  };

  struct Pulse {
    long index = 0;
    EqCfePhase cfe;
    EqCpePhase cpe;
  };

  struct Flags {
    bool fade = false;
    bool slip = false;
    SymSide side;
  };

  void apply_updates(const EqCtl& ctl, bool reload);
  void queue_update(const Update& update);
  bool load_between(long first, long last) const;
  void complete_dd(Adapt& adapt);
  Update make_update(const Adapt& adapt, const std::array<int64_t, 2>& er,
                     const std::array<int64_t, 2>& ei) const;
  bool has_update(const Adapt& adapt) const;
  std::array<double, 4> exact_sums(const std::array<Cplx, WINDOW>& wx, const std::array<Cplx, WINDOW>& wy,
                                   unsigned k, bool dp) const;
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
  std::array<Cplx, 3> a_prev_{};
  std::array<Cplx, 3> b_prev_{};
  EqMap map_{};
  bool swap_before_ = false;
  bool exchange_ = false;
  bool request_previous_ = false;
  bool request_pending_ = false;
  unsigned request_remaining_ = 0;
  EqMap request_{};
  std::deque<bool> accepted_history_;
  uint32_t dispersion_ = 0;
  long saturations_ = 0;
  unsigned dispersion_count_ = 0;

  // dd setting
  uint16_t snr_ = 0;
  std::deque<Adapt> adapts_;
  std::array<uint32_t, 2> psi_{};
  std::array<int32_t, 2> nu_{};
  unsigned hold_ = 0;
  unsigned settle_ = SETTLE_BEATS;
  bool dd_active_ = false;
  uint8_t dd_step_ = 0;
  std::deque<Pulse> cfe_pulses_;
  std::deque<Pulse> cpe_pulses_;
  long cfe_count_ = 0;
  long cpe_count_ = 0;

  // tap window
  std::array<Acc, ENTRIES> snapshot_{};
  Acc read_{};
  std::array<Acc, ENTRIES> staging_{};
  bool load_pending_ = false;
  bool pending_at_start_ = false;
  std::deque<long> load_beats_;

  // dp-bpsk separation and degenerate detector
  std::array<Cplx, 2> last_symbol_{};
  std::array<Rails, 2> stat_{};
  std::deque<StatSample> stat_samples_;
  std::deque<Separation> separations_;
  std::array<Rails, 3> detect_{};
  std::deque<DetectSample> detect_samples_;
  bool reload_noted_ = false;
  long detector_reloads_ = 0;

  // y row reload report
  bool reload_last_ = false;
  bool reload_event_ = false;
  bool reload_mark_ = false;
  std::deque<long> reload_windows_;
};

}  // namespace nsy_model
