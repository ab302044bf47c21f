#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "nsy_model_beats.h"

namespace nsy_model {

struct TrCfg {
  uint32_t step_nominal = 0x80000000u;
  uint32_t step_recip = 131072;
  uint8_t kp_acq = 9;
  uint8_t ki_acq = 21;
  uint8_t kp_trk = 12;
  uint8_t ki_trk = 27;
  uint8_t lw_shift = 14;
};

struct TrCtl {
  bool flush = false;
  bool track = false;
  bool holdover = false;
};

struct TrSts {
  uint32_t step = 0;
  uint32_t step_long = 0;
  bool step_long_valid = false;
  uint16_t ted_power = 0;
  bool slip = false;
  uint32_t slip_count = 0;
  bool full = false;
};

class Tr {
 public:
  // loss budget only: the cubic Lagrange interpolation in floating point, rounded once
  void set_float(bool on) { float_form_ = on; }

  static constexpr unsigned MAX_OUTPUTS = 17;
  static constexpr unsigned LOOP_DELAY = 20;
  static constexpr unsigned GATE_DELAY = 14;
  static constexpr unsigned REPACK_DEPTH = 48;
  static constexpr unsigned FULL_LEVEL = 24;
  static constexpr unsigned DEFER_FILL = 28;

  // one T/2 output between the interpolator and the repacker
  struct Slot {
    Cplx x;
    Cplx y;
    bool centre = false;
    uint8_t didx = 0;
    uint16_t tag = 0;
    uint8_t sidx = 0;
    uint16_t mu = 0;
    bool fade = false;
    bool marker = false;
    bool slip = false;
  };

  // positions of one window
  struct Positions {
    unsigned count = 0;
    bool centre0 = false;
    std::array<unsigned, MAX_OUTPUTS> base{};
    std::array<uint16_t, MAX_OUTPUTS> mu{};
  };

  Tr() { reset(); }

  // state after reset or flush
  void reset();

  // one accepted beat with the controls of its cycle, true when an output beat follows
  // fsy_tr_defer of the cycle, ahead of a step in that cycle
  void set_defer(bool defer) { defer_ = defer; }

  bool step(const SmpBeat& in, Mode mode, const TrCfg& cfg, const TrCtl& ctl, const Fade& fade,
            T2Beat& out);

  // anti-alias filter, band from the nominal step, centre tap first
  static constexpr unsigned AAF_HALF = 4;
  static unsigned aaf_band(uint32_t step_nominal);
  static const std::array<std::array<int32_t, AAF_HALF + 1>, 4>& aaf_table();

  TrSts status() const { return status_; }
  TrSts idle_status() const {
    TrSts sts = status_;
    sts.slip = false;
    return sts;
  }

  static Positions positions(uint32_t phase, uint64_t advance, uint32_t step_recip);
  static int16_t interpolate(int32_t xm, int32_t x0, int32_t x1, int32_t x2, uint16_t mu);
  static int16_t interpolate_float(int32_t xm, int32_t x0, int32_t x1, int32_t x2, uint16_t mu);

  int32_t integrator() const { return integrator_; }
  uint32_t phase() const { return phase_; }
  long beats() const { return beat_; }
  long slips() const { return slip_count_; }
  long loads() const { return loads_; }
  long older_loads() const { return older_loads_; }
  unsigned max_outputs() const { return max_outputs_; }
  unsigned fill() const { return fill_; }

 private:
  bool core(const SmpBeat& in, const TrCfg& cfg, const TrCtl& ctl, const Fade& fade, T2Beat& out);
  SmpBeat filter(const TrCfg& cfg) const;

  std::deque<SmpBeat> raw_;
  long raw_count_ = 0;
  SmpBeat pending_;
  bool float_form_ = false;
  struct Input {
    SmpBeat beat;
    bool fade = false;
    bool hold = false;
    bool track = false;
    uint8_t kp_acq = 0;
    uint8_t ki_acq = 0;
    uint8_t kp_trk = 0;
    uint8_t ki_trk = 0;
  };

  struct Result {
    long shift_beat = 0;
    uint32_t value = 0;
    uint16_t tag = 0;
  };

  struct Long {
    bool valid = false;
    uint32_t value = 0;
    uint16_t tag = 0;
  };

  void gate(std::vector<Slot>& slots, std::vector<Slot>& survivors);
  bool repack(const std::vector<Slot>& slots, const Fade& fade, T2Beat& out);

  long beat_ = 0;
  std::deque<Input> inputs_;
  std::deque<int64_t> errors_;
  std::deque<bool> window_faded_;
  int32_t integrator_ = 0;
  // gear shifts and dwell count
  unsigned gear_kp_ = 0;
  unsigned gear_ki_ = 0;
  unsigned gear_count_ = 0;
  int32_t step_integrator_ = 0;
  uint32_t phase_ = 0;
  std::deque<std::pair<uint32_t, uint64_t>> advances_;

  // detector history per stream, newest first
  std::array<std::array<Cplx, 2>, 2> history_{};
  bool previous_base15_ = false;
  std::deque<std::vector<Slot>> windows_;
  std::deque<std::pair<long, int64_t>> ted_updates_;

  // gate and repacker
  bool armed_ = false;
  unsigned remaining_ = 0;
  bool cool_ = false;
  unsigned gate_phase_ = 0;
  bool pend_slip_ = false;
  bool pend_marker_ = false;
  std::vector<Slot> gated_;
  bool gated_valid_ = false;
  std::vector<Slot> buffer_;
  unsigned fill_ = 0;
  bool defer_ = false;
  bool full_ = false;

  // long window
  uint64_t long_sum_ = 0;
  uint64_t long_count_ = 0;
  std::deque<Result> results_;
  Long r0_;
  Long r1_;

  TrSts status_;
  uint32_t slip_count_ = 0;
  long loads_ = 0;
  long older_loads_ = 0;
  unsigned max_outputs_ = 0;
};

}  // namespace nsy_model
