#pragma once

// reference of nsy_ain written from doc/units/nsy_ain.rst, stepped once per
// accepted converter beat

#include <cstdint>
#include <map>
#include <vector>

namespace ain_ref {

inline int64_t shr(int64_t v, unsigned k) { return k == 0 ? v : (v >= 0 ? v >> k : -((-v - 1) >> k) - 1); }
inline int64_t rnd(int64_t v, unsigned k) { return k == 0 ? v : shr(v + (int64_t{1} << (k - 1)), k); }
inline int64_t sat(int64_t v, unsigned w) {
  const int64_t lim = (int64_t{1} << (w - 1)) - 1;
  return v > lim ? lim : (v < -lim ? -lim : v);
}

struct Fade {
  bool active = false;
  uint16_t onset = 0;
  bool ended = false;
  uint16_t finish = 0;
};

inline bool tag_after(uint16_t tag, uint16_t ref) { return ((uint16_t)(tag - ref) & 0x8000) == 0; }
inline bool tag_in_fade(const Fade& f, uint16_t tag) {
  return f.active && tag_after(tag, f.onset) && !(f.ended && tag_after(tag, f.finish));
}

struct Cfg {
  unsigned deskew[4] = {0, 0, 0, 0};
  unsigned dc_shift = 15;
  int iq_gain[2] = {16384, 16384};
  int iq_phase[2] = {0, 0};
  bool agc_en = false;
  unsigned agc_target = 0;
  unsigned agc_attack = 4;
  unsigned agc_decay = 10;
};

struct Out {
  bool valid = false;
  int64_t smp[4][16] = {};  // lanes XI, XQ, YI, YQ
  uint16_t tag = 0;
  bool fade = false;
};

struct Sts {
  bool power_valid = false;
  uint16_t power_tag = 0;
  uint32_t power = 0;
  unsigned gain = 4096;
  bool locked = false;
};

class Model {
 public:
  explicit Model(const Cfg& cfg) : cfg_(cfg) {}

  // one accepted beat: raw lane samples and the controls arriving with it
  void step(const int raw[4][16], bool hold, const Fade& fade, Out& out, Sts& sts) {
    const int64_t k = k_++;
    for (int lane = 0; lane < 4; ++lane)
      for (int s = 0; s < 16; ++s) raw_[lane].push_back(raw[lane][s]);

    // stage 1 of beat k
    std::vector<std::vector<int64_t>> d(4, std::vector<int64_t>(16));
    for (int lane = 0; lane < 4; ++lane) {
      unsigned skew = cfg_.deskew[lane] > 32 ? 32 : cfg_.deskew[lane];
      for (int s = 0; s < 16; ++s) {
        int64_t i = 16 * k + s - skew;
        d[lane][s] = i < 0 ? 0 : raw_[lane][i];
      }
    }
    deskewed_.push_back(d);

    // stage 3 of beat k-2 and the mean update
    if (k >= 2) {
      const auto& prev = deskewed_[k - 2];
      std::vector<std::vector<int64_t>> v(4, std::vector<int64_t>(16));
      bool held = hold || tag_in_fade(fade, tag(k - 2));
      for (int lane = 0; lane < 4; ++lane) {
        int64_t sum = 0;
        for (int s = 0; s < 16; ++s) {
          v[lane][s] = 4 * prev[lane][s] - rnd(mean_[lane], 14);
          sum += prev[lane][s];
        }
        if (!held) mean_[lane] += rnd(sum * 4096 - mean_[lane], cfg_.dc_shift);
      }
      // i/q correction is a pure function of the beat
      for (int p = 0; p < 2; ++p) {
        for (int s = 0; s < 16; ++s) {
          int64_t i_val = v[2 * p][s], q_val = v[2 * p + 1][s];
          v[2 * p + 1][s] = sat(rnd(cfg_.iq_gain[p] * q_val + cfg_.iq_phase[p] * i_val, 14), 12);
        }
      }
      corrected_.push_back(v);
    }

    // state write and products of beat k-5 use the registers before this update
    if (k >= 5) {
      gain_of_.push_back(gain_);
      state_of_.push_back(State{avg_ >> 8, run_, age_});
      const auto& v = corrected_[k - 5];
      std::vector<std::vector<int64_t>> o(4, std::vector<int64_t>(16));
      uint64_t power = 0;
      for (int lane = 0; lane < 4; ++lane) {
        for (int s = 0; s < 16; ++s) {
          o[lane][s] = sat(rnd(v[lane][s] * int64_t(gain_), 14), 10);
          power += uint64_t(o[lane][s] * o[lane][s]);
        }
      }
      outputs_.push_back(o);
      powers_.push_back(power);
    }

    // gain register update in this cycle
    bool restore_now = restore_pending_;
    restore_pending_ = false;
    const bool kept_ok = kept_ok_;
    if (restore_now) {
      gain_ = restore_value_.gain;
      avg_ = int64_t(restore_value_.gain) << 8;
      run_ = restore_value_.run;
      age_ = restore_value_.age;
      kept_ = restore_value_;
      kept_ok_ = true;
      ++restores_;
    } else if (k >= 11) {
      bool held = !cfg_.agc_en || hold || tag_in_fade(fade, tag(k - 11));
      if (!held) {
        uint64_t p = powers_[k - 11];
        uint64_t target = uint64_t(cfg_.agc_target) * 256;
        // tracking gear after 255 locked updates in a row without an underload, kept through
        // underloads, steps 2^-4 of the acquisition steps
        // except the attack above twice the target and the decay below a quarter of it
        const bool locked = age_ < 1023 && gain_ != 64 && gain_ != 65535;
        const bool track = run_ == 255;
        const unsigned attack = track && p <= 2 * target ? gear(cfg_.agc_attack) : cfg_.agc_attack;
        const unsigned decay = track && 4 * p >= target ? gear(cfg_.agc_decay) : cfg_.agc_decay;
        run_ = locked && (4 * p >= target || track) ? (run_ < 255 ? run_ + 1 : 255) : 0;
        const bool overload = p > 2 * target;
        avg_ = locked && !overload ? avg_ + rnd(int64_t(gain_) * 256 - avg_, 8) : int64_t(gain_) * 256;
        if (p > target) {
          int64_t st = rnd(gain_, attack);
          if (st < 1) st = 1;
          int64_t g = int64_t(gain_) - st;
          gain_ = unsigned(g < 64 ? 64 : g);
          age_ = 0;
        } else {
          if (p < target) {
            int64_t st = rnd(gain_, decay);
            if (st < 1) st = 1;
            int64_t g = int64_t(gain_) + st;
            gain_ = unsigned(g > 65535 ? 65535 : g);
          }
          if (age_ < 1023) ++age_;
        }
      }
    }

    if (!fade.active) kept_ok_ = false;

    // restore request in this cycle on the rise of a fade in effect, loaded with the next beat
    const bool effect = fade.active && !fade.ended;
    if (cfg_.agc_en && effect && !effect_prev_) {
      if (kept_ok && kept_onset_ == fade.onset) {
        restore_pending_ = true;
        restore_value_ = kept_;
      } else if (k >= 5) {
        uint16_t delta = uint16_t(tag(k - 5) - fade.onset + 1);
        int64_t limit = k - 5 < 2047 ? k - 5 : 2047;
        if (delta >= 1 && delta <= limit) {
          restore_pending_ = true;
          restore_value_ = state_of_[k - 5 - delta];
          kept_onset_ = fade.onset;
        }
      }
    }
    effect_prev_ = effect;

    out = Out{};
    if (k >= 6) {
      out.valid = true;
      for (int lane = 0; lane < 4; ++lane)
        for (int s = 0; s < 16; ++s) out.smp[lane][s] = outputs_[k - 6][lane][s];
      out.tag = tag(k - 6);
      out.fade = tag_in_fade(fade, out.tag);
    }
    sts = Sts{};
    if (k >= 10) {
      sts.power_valid = true;
      sts.power = uint32_t(powers_[k - 10]);
      sts.power_tag = tag(k - 10);
    }
    sts.gain = gain_;
    sts.locked = age_ < 1023 && gain_ != 64 && gain_ != 65535;
  }

  unsigned gain() const { return gain_; }
  bool tracking() const { return run_ == 255; }
  // gain average in units of 2^-8
  int64_t average() const { return avg_; }
  long restores() const { return restores_; }
  // gain that applied to beat m, and the gain of the history entry written with it
  unsigned gain_of(int64_t m) const { return gain_of_[m]; }
  unsigned entry_gain_of(int64_t m) const { return unsigned(state_of_[m].gain); }
  int64_t beats() const { return k_; }

 private:
  struct State {
    int64_t gain = 4096;
    unsigned run = 0;
    unsigned age = 1023;
  };

  static uint16_t tag(int64_t k) { return uint16_t(k); }
  static unsigned gear(unsigned shift) { return shift + 4 > 15 ? 15 : shift + 4; }

  Cfg cfg_;
  int64_t k_ = 0;
  std::vector<int64_t> raw_[4];
  std::vector<std::vector<std::vector<int64_t>>> deskewed_;
  std::vector<std::vector<std::vector<int64_t>>> corrected_;
  std::vector<std::vector<std::vector<int64_t>>> outputs_;
  std::vector<uint64_t> powers_;
  std::vector<unsigned> gain_of_;
  std::vector<State> state_of_;
  int64_t mean_[4] = {0, 0, 0, 0};
  unsigned gain_ = 4096;
  int64_t avg_ = 4096 * 256;
  unsigned age_ = 1023;
  unsigned run_ = 0;
  bool effect_prev_ = false;
  bool restore_pending_ = false;
  State restore_value_;
  State kept_;
  uint16_t kept_onset_ = 0;
  bool kept_ok_ = false;
  long restores_ = 0;
};

}  // namespace ain_ref
