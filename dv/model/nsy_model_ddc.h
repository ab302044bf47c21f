#pragma once

#include <array>
#include <cstdint>
#include <deque>

#include "nsy_model_beats.h"

namespace nsy_model {

struct DdcCfg {
  uint8_t dec_log2 = 0;
};

struct DdcCtl {
  bool flush = false;
  bool freq_load = false;
  uint32_t freq = 0;
};

struct DdcSts {
  bool beat_valid = false;
  uint8_t beat_didx = 0;
  uint16_t beat_tag = 0;
  uint32_t beat_power = 0;
  uint32_t freq = 0;
};

class Ddc {
 public:
  // loss budget only: the mixer with exact sine and cosine of the 32-bit phase
  void set_float(bool on) { float_form_ = on; }

  static constexpr unsigned STAGES = 6;
  static constexpr unsigned HALFBAND_TAPS = 15;
  static constexpr int32_t CENTRE = 16384;
  static constexpr std::array<int32_t, 4> COEF = {10044, -2475, 744, -121};
  static constexpr uint32_t LEVEL_UNITY = 2048;
  static constexpr uint32_t LEVEL_MIN = 64;
  static constexpr uint32_t LEVEL_TARGET = 1u << 21;

  Ddc();

  // reset clears the frequency register, a flush keeps it
  void reset();
  void flush();

  // one accepted beat with the controls of its cycle, true when an output beat follows
  bool step(const SmpBeat& in, const DdcCfg& cfg, const DdcCtl& ctl, const Fade& fade,
            SmpBeat& out);

  DdcSts status() const { return status_; }
  DdcSts idle_status() const {
    DdcSts sts = status_;
    sts.beat_valid = false;
    return sts;
  }

  static int32_t sine(unsigned phase);
  static int32_t cosine(unsigned phase) { return sine((phase + 256) & 1023); }
  static unsigned phase_index(uint32_t theta);

  long beats() const { return beat_; }
  uint32_t phase() const { return phase_; }
  uint32_t level() const { return levels_.back().value; }

 private:
  bool float_form_ = false;
  struct Pair {
    int32_t x_re = 0;
    int32_t x_im = 0;
    int32_t y_re = 0;
    int32_t y_im = 0;
  };

  struct Halfband {
    std::array<Pair, HALFBAND_TAPS> history{};
    uint64_t count = 0;
    // true with an output when the pushed sample completes one
    bool push(const Pair& in, Pair& out);
  };

  // samples are kept unscaled with the input beat that formed them, because the level
  // gain that applies to them is only known once earlier output beats have left
  struct Pending {
    long emit_beat = 0;
    long status_beat = 0;
    long last_beat = 0;
    SmpBeat beat;
    std::array<Pair, SMP_PER_BEAT> raw{};
    std::array<long, SMP_PER_BEAT> formed{};
    uint32_t power = 0;
  };

  // level gain from input beat from on
  struct Level {
    long from;
    uint32_t value;
  };

  void gearbox(const Pair& sample, unsigned n, uint16_t tag);
  void scale(Pending& pending, unsigned n, bool faded);

  uint32_t freq_ = 0;
  uint32_t phase_ = 0;
  long beat_ = 0;
  std::array<Halfband, STAGES> stages_{};
  uint64_t gear_count_ = 0;
  SmpBeat gear_beat_;
  std::array<Pair, SMP_PER_BEAT> gear_raw_{};
  std::array<long, SMP_PER_BEAT> gear_formed_{};
  long start_beat_ = 0;
  long previous_start_ = -1;
  std::deque<long> loads_;
  std::deque<Pending> pending_;
  std::deque<Level> levels_;
  DdcSts status_;
};

}  // namespace nsy_model
