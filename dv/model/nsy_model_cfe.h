#pragma once

#include <array>
#include <cstdint>
#include <deque>

#include "nsy_model_beats.h"
#include "nsy_model_math.h"

namespace nsy_model {

// M-th power of a symbol, 16 bits per rail
struct MPower {
  int64_t re = 0;
  int64_t im = 0;
};

MPower mth_power(const Cplx& z, bool qpsk);

// floating-point forms for the loss budget, at the scales of the functions they stand for
MPower mth_power_float(const Cplx& z, bool qpsk);
int64_t angle_float(int64_t sum_re, int64_t sum_im, unsigned angle_bits);
Cplx derotate_float(const Cplx& z, double turns);

// rotation of a symbol by minus the 10-bit derotator phase p
Cplx derotate(const Cplx& z, unsigned phase10);

const std::array<int32_t, 257>& sine_table();

// kf and kr are the acquisition gains under their names from before the gear shift.
// track also selects the held rate and the range reduction, so a caller that selects
// the gain itself sets it in both gears and still passes track
struct CfeCfg {
  uint8_t win_log2 = 5;
  uint8_t lpf_shift = 1;
  union {
    uint8_t kf_acq = 2;
    uint8_t kf;
  };
  union {
    uint8_t kr_acq = 6;
    uint8_t kr;
  };
  uint8_t kf_trk = 4;
  uint8_t kr_trk = 9;
  uint32_t front_scale = 4096;
};

struct CfeCtl {
  bool flush = false;
  bool loop_en = false;
  bool track = false;
  bool holdover = false;
  uint32_t front_step = 0;
};

struct CfeSts {
  bool freq_valid = false;
  int32_t freq = 0;
  uint16_t variance = 0;
  bool operator==(const CfeSts& other) const {
    return freq_valid == other.freq_valid && freq == other.freq && variance == other.variance;
  }
};

struct CfePhase {
  bool valid = false;
  uint16_t phase = 0;
  uint16_t step = 0;
  bool operator==(const CfePhase& other) const {
    return valid == other.valid && phase == other.phase && step == other.step;
  }
};

class Cfe {
 public:
  // loss budget only: mth powers, angles and the derotation in floating point
  void set_float(bool on) { float_form_ = on; }

  struct Out {
    SymBeat beat;
    CfePhase phase;
    CfeSts sts;
    bool exchange = false;
  };

  // output beat n leaves after beat n + LATENCY, the update of a window closing with
  // beat c reaches beat c + LOOP_LATENCY, with the gains of beat c + GAIN_DELAY
  static constexpr unsigned LATENCY = 9;
  static constexpr unsigned LOOP_LATENCY = 23;
  static constexpr unsigned GAIN_DELAY = 22;
  // a window takes its length when its first beat reaches the window sum stage
  static constexpr unsigned LENGTH_DELAY = 12;

  Cfe() { reset(); }

  void reset();

  // one accepted beat with its stream exchange mark, returns output beat n of input beat n
  Out step(const SymBeat& in, Mode mode, const CfeCfg& cfg, const CfeCtl& ctl, const Fade& fade,
           bool exchange = false);

  uint64_t beats() const { return beat_; }

  // exact sums of the symbol and the beat differentials of the last stepped beat (B_n, G_n)
  struct BeatSums {
    int64_t symbol_re = 0;
    int64_t symbol_im = 0;
    int64_t beat_re = 0;
    int64_t beat_im = 0;
  };
  const BeatSums& last_sums() const { return last_sums_; }
  // closed windows whose estimate took the fine angle, and beats summed into the open window
  uint64_t fine_windows() const { return fine_windows_; }
  uint32_t window_fill() const { return window_fill_; }

 private:
  bool float_form_ = false;
  struct Close {
    uint64_t beat;
    int64_t estimate;
    bool clean;
    bool loop_en;
    unsigned win_log2;
  };
  struct Products {
    uint64_t beat;
    int64_t coarse_re;
    int64_t coarse_im;
    int64_t fine_re;
    int64_t fine_im;
    bool excluded;
    bool loop_en;
  };
  struct Update {
    uint64_t beat;
    uint64_t add;
    uint16_t variance;
    bool freq_valid;
  };

  void run_loop(const Close& close, const CfeCfg& cfg, bool track);

  uint64_t beat_ = 0;
  uint64_t freq_ = 0;
  uint32_t theta_ = 0;
  std::array<MPower, STREAMS> prev_{};
  std::array<std::array<MPower, SYM_PER_BEAT>, STREAMS> prev_beat_{};
  bool prev_excluded_ = false;
  BeatSums last_sums_;
  uint64_t fine_windows_ = 0;
  std::deque<Products> products_;
  uint32_t window_fill_ = 0;
  uint32_t window_len_ = 0;
  int64_t sum_re_ = 0;
  int64_t sum_im_ = 0;
  int64_t fine_re_ = 0;
  int64_t fine_im_ = 0;
  bool window_clean_ = true;
  int64_t smooth_ = 0;
  int64_t rate_ = 0;
  int64_t held_ = 0;
  unsigned windows_ = 0;
  unsigned quiet_ = 0;
  unsigned win_prev_ = 0;
  bool win_prev_valid_ = false;
  uint16_t variance_ = 0;
  bool freq_valid_ = false;
  uint16_t variance_loop_ = 0;
  bool freq_valid_loop_ = false;
  std::deque<Close> closes_;
  std::deque<Update> updates_;
};

}  // namespace nsy_model
