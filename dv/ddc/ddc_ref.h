#pragma once

// reference of nsy_ddc written from doc/units/nsy_ddc.rst

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <deque>
#include <vector>

namespace ddc_ref {

inline int64_t shr(int64_t v, unsigned k) { return k == 0 ? v : (v >= 0 ? v >> k : -((-v - 1) >> k) - 1); }
inline int64_t rnd(int64_t v, unsigned k) { return k == 0 ? v : shr(v + (int64_t{1} << (k - 1)), k); }
inline int64_t sat(int64_t v, unsigned w) {
  const int64_t lim = (int64_t{1} << (w - 1)) - 1;
  return v > lim ? lim : (v < -lim ? -lim : v);
}

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
};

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

// level updates by row of the limiter table, and the decay steps of one
struct LevelRows {
  uint64_t held = 0;
  uint64_t attack = 0;
  uint64_t decay = 0;
  uint64_t equal = 0;
  uint64_t decay_unit = 0;
};

struct OutBeat {
  Cplx x[16];
  Cplx y[16];
  uint16_t tag = 0;
  uint8_t didx = 0;
  bool marker = false;
  bool fade = false;
  uint64_t present_after = 0;  // presented in the cycle after this input beat is accepted
  uint32_t power = 0;
  uint64_t sts_after = 0;
};

class Model {
 public:
  Model(unsigned dec_log2, uint32_t freq, const Fade& fade = Fade{})
      : n_(dec_log2 > 6 ? 6 : dec_log2), f_(freq), fade_(fade) {
    for (int i = 0; i <= 256; ++i) qsin_[i] = std::lround(2047.0 * std::sin(2.0 * M_PI * i / 1024.0));
    hist_.assign(7, std::vector<std::deque<Cplx>>(2));
    count_.assign(7, 0);
  }

  // input beat k with tag, the frequency control arriving with it and the fade
  // window per accepted beat (looked up later for the output fade bit)
  void beat(const Cplx* x, const Cplx* y, uint16_t tag, bool freq_load, uint32_t freq) {
    const uint64_t k = k_;
    tags_.push_back(tag);
    for (unsigned s = 0; s < 16; ++s) {
      uint32_t theta = p_ + s * f_;
      unsigned p = (unsigned)(((uint64_t)theta + (1u << 21)) >> 22) & 1023u;
      int64_t sn = sinv(p);
      int64_t cs = sinv((p + 256) & 1023u);
      Cplx in[2] = {x[s], y[s]};
      Cplx m[2];
      for (int st = 0; st < 2; ++st) {
        m[st].re = sat(rnd(in[st].re * cs + in[st].im * sn, 8), 14);
        m[st].im = sat(rnd(in[st].im * cs - in[st].re * sn, 8), 14);
      }
      push(0, m, k);
    }
    p_ = p_ + 16u * f_;
    if (freq_load) {
      f_ = freq;
      loads_.push_back(k + 1);
    }
    ++k_;
  }

  std::vector<OutBeat> take() {
    std::vector<OutBeat> out;
    out.swap(done_);
    return out;
  }

  unsigned latency() const { return 7 + 4 * n_; }
  int64_t lowest_level() const { return lowest_level_; }
  const LevelRows& level_rows() const { return rows_; }
  unsigned n() const { return n_; }
  uint32_t freq() const { return f_; }

 private:
  int64_t sinv(unsigned p) const {
    unsigned q = p >> 8, i = p & 255u;
    switch (q) {
      case 0: return qsin_[i];
      case 1: return qsin_[256 - i];
      case 2: return -qsin_[i];
      default: return -qsin_[256 - i];
    }
  }

  // stage r input (r = 0 is the mixer output, which feeds stage 1)
  void push(unsigned r, const Cplx* v, uint64_t k) {
    if (r == n_) {
      gear(v, k);
      return;
    }
    static const int64_t c[4] = {10044, -2475, 744, -121};
    auto& h0 = hist_[r][0];
    auto& h1 = hist_[r][1];
    h0.push_back(v[0]);
    h1.push_back(v[1]);
    if (h0.size() > 15) {
      h0.pop_front();
      h1.pop_front();
    }
    uint64_t idx = count_[r]++;
    if ((idx & 1) == 0) return;
    // window holds x(idx-14 .. idx), zero before the start
    Cplx o[2];
    for (int st = 0; st < 2; ++st) {
      auto& h = hist_[r][st];
      auto at = [&](int64_t back) -> Cplx {  // x(idx - back)
        if ((int64_t)idx - back < 0) return Cplx{};
        return h[h.size() - 1 - back];
      };
      // centre x(2m - 6) with 2m + 1 = idx
      int64_t wre = 16384 * at(7).re, wim = 16384 * at(7).im;
      for (int u = 1; u <= 4; ++u) {
        wre += c[u - 1] * (at(7 + (2 * u - 1)).re + at(7 - (2 * u - 1)).re);
        wim += c[u - 1] * (at(7 + (2 * u - 1)).im + at(7 - (2 * u - 1)).im);
      }
      o[st].re = sat(rnd(wre, 15), 14);
      o[st].im = sat(rnd(wim, 15), 14);
    }
    push(r + 1, o, k);
  }

  // level limiter: U of output beat j applies to samples formed from beat e_j + 6
  int64_t level_update(int64_t level, uint32_t power, bool faded) {
    const int64_t target = int64_t{1} << 21;
    if (n_ == 0) return 2048;
    if (faded) {
      ++rows_.held;
      return level;
    }
    if (power == target) {
      ++rows_.equal;
      return level;
    }
    if (power > target) {
      ++rows_.attack;
      return std::max<int64_t>(level - std::max<int64_t>(1, level >> 6), 64);
    }
    ++rows_.decay;
    rows_.decay_unit += (level >> 9) == 0;
    return std::min<int64_t>(level + std::max<int64_t>(1, level >> 9), 2048);
  }

  void gear(const Cplx* z, uint64_t k) {
    unsigned shift = 14 - n_ / 2;
    while (!levels_.empty() && levels_.front().first <= k) {
      level_ = levels_.front().second;
      levels_.pop_front();
    }
    lowest_level_ = std::min(lowest_level_, level_);
    uint64_t m = gcount_++;
    unsigned pos = m % 16;
    if (pos == 0) {
      cur_ = OutBeat{};
      first_k_ = k;
    }
    cur_.x[pos].re = sat(rnd(z[0].re * level_, shift), 10);
    cur_.x[pos].im = sat(rnd(z[0].im * level_, shift), 10);
    cur_.y[pos].re = sat(rnd(z[1].re * level_, shift), 10);
    cur_.y[pos].im = sat(rnd(z[1].im * level_, shift), 10);
    for (int st = 0; st < 2; ++st) {
      const int64_t re = sat(rnd(z[st].re, 3 - n_ / 2), 10);
      const int64_t im = sat(rnd(z[st].im, 3 - n_ / 2), 10);
      fixed_power_ += static_cast<uint64_t>(re * re + im * im);
    }
    if (pos == 15) {
      uint64_t j = m / 16;
      cur_.tag = tags_[first_k_];
      cur_.didx = (uint8_t)j;
      cur_.marker = false;
      for (uint64_t l : loads_) {
        if (l <= first_k_ && (j == 0 || l > prev_first_k_)) cur_.marker = true;
      }
      prev_first_k_ = first_k_;
      cur_.present_after = k + 6 + 4 * n_;
      cur_.sts_after = k + 9 + 4 * n_;
      uint64_t p = 0;
      for (int s = 0; s < 16; ++s) {
        p += cur_.x[s].re * cur_.x[s].re + cur_.x[s].im * cur_.x[s].im;
        p += cur_.y[s].re * cur_.y[s].re + cur_.y[s].im * cur_.y[s].im;
      }
      // the log reports the power before the limiter, the limiter uses its own output
      cur_.power = (uint32_t)fixed_power_;
      fixed_power_ = 0;
      chain_level_ = level_update(chain_level_, (uint32_t)p, tag_in_fade(fade_, cur_.tag));
      levels_.push_back({k + 6, chain_level_});
      done_.push_back(cur_);
    }
  }

  unsigned n_;
  uint32_t f_;
  Fade fade_;
  int64_t level_ = 2048;
  int64_t chain_level_ = 2048;
  int64_t lowest_level_ = 2048;
  LevelRows rows_;
  uint64_t fixed_power_ = 0;
  std::deque<std::pair<uint64_t, int64_t>> levels_;
  int64_t qsin_[257];
  uint32_t p_ = 0;
  uint64_t k_ = 0;
  std::vector<uint16_t> tags_;
  std::vector<uint64_t> loads_;
  std::vector<std::vector<std::deque<Cplx>>> hist_;
  std::vector<uint64_t> count_;
  uint64_t gcount_ = 0;
  uint64_t first_k_ = 0;
  uint64_t prev_first_k_ = 0;
  OutBeat cur_;
  std::vector<OutBeat> done_;
};

}  // namespace ddc_ref
