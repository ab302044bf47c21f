#pragma once

#include <array>
#include <cstdint>
#include <deque>

#include "nsy_model_beats.h"

namespace nsy_model {

// converter word, lane L sample s at bits [L*128 + s*8 +: 8]
struct AdcBeat {
  static constexpr unsigned WIDTH = ADC_DATA_W;
  std::array<std::array<int8_t, SMP_PER_BEAT>, ADC_LANES> lane{};
};

inline void write(BitWriter& out, const AdcBeat& value) {
  for (const auto& lane : value.lane) {
    for (int8_t sample : lane) out.put(ADC_W, static_cast<uint8_t>(sample));
  }
}

inline void read(BitReader& in, AdcBeat& value) {
  for (auto& lane : value.lane) {
    for (int8_t& sample : lane) sample = static_cast<int8_t>(in.get_signed(ADC_W));
  }
}

struct AinCfg {
  std::array<uint8_t, ADC_LANES> deskew{};
  uint8_t dc_shift = 0;
  std::array<int16_t, STREAMS> iq_gain{16384, 16384};
  std::array<int16_t, STREAMS> iq_phase{};
  bool agc_en = false;
  uint16_t agc_target = 0;
  uint8_t agc_attack = 0;
  uint8_t agc_decay = 0;
};

struct AinCtl {
  bool flush = false;
  bool hold = false;
};

struct AinSts {
  bool power_valid = false;
  uint16_t power_tag = 0;
  uint32_t power = 0;
  uint16_t agc_gain = 4096;
  bool agc_locked = false;
};

class Ain {
 public:
  static constexpr unsigned LATENCY = 7;
  static constexpr unsigned POWER_LATENCY = 11;
  static constexpr uint32_t GAIN_UNITY = 4096;
  static constexpr uint32_t GAIN_MIN = 64;
  static constexpr uint32_t GAIN_MAX = 65535;
  static constexpr unsigned AGE_MAX = 1023;
  static constexpr unsigned RUN_MAX = 255;
  static constexpr unsigned HISTORY = 2048;
  static constexpr unsigned AVERAGE_FRAC = 8;

  Ain() { reset(); }

  // state after reset or flush, with the reset values of power and power_tag, which a flush
  // keeps and which are defined only with power_valid after it
  void reset();

  // one accepted beat with the controls of its cycle, true when output beat n-6 follows
  bool step(const AdcBeat& in, const AinCfg& cfg, const AinCtl& ctl, const Fade& fade,
            SmpBeat& out);

  // status in the cycle after the last accepted beat
  AinSts status() const { return status_; }

  // status in an idle cycle after that
  AinSts idle_status() const {
    AinSts sts = status_;
    sts.power_valid = false;
    return sts;
  }

  uint32_t gain() const { return gain_; }
  uint32_t average() const { return average_; }
  bool tracking() const { return run_ == RUN_MAX; }
  long beats() const { return beat_; }
  long restores() const { return restores_; }

 private:
  using Lanes = std::array<std::array<int32_t, SMP_PER_BEAT>, ADC_LANES>;

  struct Stage {
    bool valid = false;
    long beat = 0;
    Lanes lanes{};
  };

  struct Power {
    long beat = 0;
    uint32_t value = 0;
  };

  // loop state of one beat in the restore history
  struct LoopState {
    uint32_t gain = GAIN_UNITY;
    unsigned run = 0;
    unsigned age = AGE_MAX;
  };

  uint32_t update_gain(uint32_t power, const AinCfg& cfg, const AinCtl& ctl, const Fade& fade);

  long beat_ = 0;
  std::array<std::array<int8_t, 2 * SMP_PER_BEAT>, ADC_LANES> raw_{};
  std::array<int32_t, ADC_LANES> mean_{};
  std::array<Stage, LATENCY - 1> stage_{};
  uint32_t gain_ = GAIN_UNITY;
  uint32_t average_ = GAIN_UNITY << AVERAGE_FRAC;
  unsigned age_ = AGE_MAX;
  unsigned run_ = 0;
  bool previous_effect_ = false;
  bool restore_pending_ = false;
  LoopState restore_state_;
  LoopState kept_;
  uint16_t kept_onset_ = 0;
  bool kept_valid_ = false;
  std::deque<LoopState> states_;
  long states_base_ = 0;
  std::deque<Power> powers_;
  AinSts status_;
  long restores_ = 0;
};

}  // namespace nsy_model
