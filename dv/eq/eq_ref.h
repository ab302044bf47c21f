// reference model of nsy_eq, written from doc/units/nsy_eq.rst
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <optional>

namespace eqref {

constexpr int kT2 = 16;
constexpr int kSym = 8;
constexpr int kTaps = 7;
constexpr int kWin = 21;
constexpr int64_t kR2 = 65536;
constexpr int64_t kAccMax = (1 << 23) - 1;
constexpr int64_t kAccUnity = 1 << 21;
constexpr int kSymMax = 511;

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
  bool operator==(const Cplx& o) const { return re == o.re && im == o.im; }
};

struct Side {
  bool fade = false;
  bool marker = false;
  bool slip = false;
  uint32_t erase = 0;
  uint32_t tag = 0;
  uint32_t didx = 0;
  uint32_t sidx = 0;
  uint32_t mu = 0;
  bool operator==(const Side& o) const {
    return fade == o.fade && marker == o.marker && slip == o.slip && erase == o.erase &&
           tag == o.tag && didx == o.didx && sidx == o.sidx && mu == o.mu;
  }
};

struct Fade {
  bool active = false;
  uint32_t onset = 0;
  bool ended = false;
  uint32_t finish = 0;
};

struct BeatIn {
  std::array<Cplx, kT2> x{};
  std::array<Cplx, kT2> y{};
  Side side;
};

// controls as sampled in the cycle the beat is accepted
struct Ctl {
  bool dp = false;
  bool cma_en = false;
  bool dd_en = false;
  bool freeze = false;
  bool ortho = false;
  int step = 0;
  int decim = 0;
  int lane = 0;
  int dd_step = 0;
  int dd_decim = 0;
  Fade fade;
};

struct BeatOut {
  std::array<Cplx, kSym> x{};
  std::array<Cplx, kSym> y{};
  Side side;
};

inline int64_t floor_shift(int64_t v, int k) {
  // arithmetic shift, floor for negative values
  return v >= 0 ? (v >> k) : -((-v + ((int64_t(1) << k) - 1)) >> k);
}

inline int64_t rnd(int64_t v, int k) {
  if (k == 0) return v;
  return floor_shift(v + (int64_t(1) << (k - 1)), k);
}

inline int64_t sat(int64_t v, int64_t max) { return v > max ? max : (v < -max ? -max : v); }

inline bool tag_after(uint32_t tag, uint32_t ref) { return (((tag - ref) & 0xffff) >> 15) == 0; }

inline bool tag_in_fade(const Fade& f, uint32_t tag) {
  return f.active && tag_after(tag, f.onset) && !(f.ended && tag_after(tag, f.finish));
}

// branch order xx, xy, yx, yy
enum { XX = 0, XY = 1, YX = 2, YY = 3 };

using Row = std::array<Cplx, kTaps>;
using Taps = std::array<Row, 4>;

class Model {
 public:
  Model() { flush(); }

  void flush() {
    n_ = 0;
    taps_ = identity();
    xb1_ = {};
    xb2_ = {};
    xb3_ = {};
    yb1_ = {};
    yb2_ = {};
    yb3_ = {};
    fade_hist_.clear();
    slip_hist_.clear();
    side_hist_.clear();
    pending_.clear();
    disp_pending_.clear();
    windows_.clear();
    map_swap_ = false;
    map_dx_ = 0;
    map_dy_ = 0;
    map_pending_ = false;
    hist_a_ = {};
    hist_b_ = {};
    disp_state_ = 0;
    disp_count_ = 0;
  }

  static Taps identity() {
    Taps t{};
    t[XX][3].re = kAccUnity;
    t[YY][3].re = kAccUnity;
    return t;
  }

  // a request that takes effect on accepted beat number apply_beat, counted from 0 after the flush
  void map_schedule(int64_t apply_beat, bool swap, int dx, int dy) {
    map_pending_ = true;
    map_apply_beat_ = apply_beat;
    map_next_swap_ = swap;
    map_next_dx_ = dx;
    map_next_dy_ = dy;
  }

  std::optional<BeatOut> step(const BeatIn& in, const Ctl& ctl) {
    const int64_t n = n_;

    // fade flag
    Side side = in.side;
    side.fade = in.side.fade || tag_in_fade(ctl.fade, in.side.tag);
    fade_hist_.push_back(side.fade);
    slip_hist_.push_back(side.slip);
    side_hist_.push_back(side);
    if (fade_hist_.size() > 2) {
      fade_hist_.pop_front();
      slip_hist_.pop_front();
    }
    if (side_hist_.size() > 2) side_hist_.pop_front();

    // tap update from window n-10, then the orthogonal reload
    Taps old = taps_;
    if (!pending_.empty() && pending_.front().apply_beat == n) {
      const Pending& p = pending_.front();
      if (!ctl.freeze) {
        for (int b = 0; b < 4; b++) {
          if (b != XX && !p.dp) continue;
          for (int i = 0; i < kTaps; i++) {
            const int64_t re = taps_[b][i].re + p.delta[b][i].re;
            const int64_t im = taps_[b][i].im + p.delta[b][i].im;
            taps_[b][i].re = sat(re, kAccMax);
            taps_[b][i].im = sat(im, kAccMax);
            if (re != taps_[b][i].re || im != taps_[b][i].im) tap_saturations_++;
          }
        }
      }
      pending_.pop_front();
    }
    if (ctl.ortho) {
      for (int i = 0; i < kTaps; i++) {
        taps_[YY][i] = {old[XX][kTaps - 1 - i].re, -old[XX][kTaps - 1 - i].im};
        taps_[YX][i] = {-old[XY][kTaps - 1 - i].re, old[XY][kTaps - 1 - i].im};
      }
    }

    // sample history, Y only on DP beats
    xb3_ = {xb2_[13], xb2_[14], xb2_[15]};
    xb2_ = xb1_;
    xb1_ = in.x;
    if (ctl.dp) {
      yb3_ = {yb2_[13], yb2_[14], yb2_[15]};
      yb2_ = yb1_;
      yb1_ = in.y;
    }

    // window n-1
    if (n >= 1) {
      const int64_t m = n - 1;
      std::array<Cplx, kWin> wx, wy;
      for (int i = 0; i < 3; i++) {
        wx[i] = xb3_[i];
        wy[i] = yb3_[i];
      }
      for (int i = 0; i < 2; i++) {
        wx[19 + i] = xb1_[i];
        wy[19 + i] = yb1_[i];
      }
      for (int i = 0; i < kT2; i++) {
        wx[3 + i] = xb2_[i];
        wy[3 + i] = yb2_[i];
      }

      Window w;
      w.dp = ctl.dp;
      w.side = side_hist_.front();
      for (int k = 0; k < kSym; k++) {
        Cplx sx{}, sy{};
        for (int i = 0; i < kTaps; i++) {
          mac(sx, taps_[XX][i], wx[2 * k + i]);
          if (ctl.dp) {
            mac(sx, taps_[XY][i], wy[2 * k + i]);
            mac(sy, taps_[YX][i], wx[2 * k + i]);
            mac(sy, taps_[YY][i], wy[2 * k + i]);
          }
        }
        w.a[k] = {sat(rnd(sx.re, 9), kSymMax), sat(rnd(sx.im, 9), kSymMax)};
        w.b[k] = ctl.dp ? Cplx{sat(rnd(sy.re, 9), kSymMax), sat(rnd(sy.im, 9), kSymMax)} : Cplx{};
      }

      // tracking setting unless cma_en is high
      const int s = ctl.cma_en ? ctl.step : ctl.dd_step;
      const int d = ctl.cma_en ? ctl.decim : ctl.dd_decim;
      const bool selected = (m & ((int64_t(1) << ctl.decim) - 1)) == 0;
      const bool update_selected = (m & ((int64_t(1) << d) - 1)) == 0;
      const bool held = fade_hist_.front() || fade_hist_.back() || slip_hist_.front() || slip_hist_.back();
      const bool sample = selected && !held;
      const bool update = update_selected && !held && (ctl.cma_en || ctl.dd_en);
      const int lane = ctl.lane;
      const int64_t dx = modulus(w.a[lane]);
      const int64_t dy = modulus(w.b[lane]);
      if (update) {
        Pending p;
        p.apply_beat = m + 10;
        p.dp = ctl.dp;
        const Cplx ex = error(w.a[lane], dx);
        const Cplx ey = error(w.b[lane], dy);
        for (int i = 0; i < kTaps; i++) {
          const Cplx sxi = wx[2 * lane + i];
          const Cplx syi = wy[2 * lane + i];
          p.delta[XX][i] = delta(ex, sxi, s);
          p.delta[XY][i] = delta(ex, syi, s);
          p.delta[YX][i] = delta(ey, sxi, s);
          p.delta[YY][i] = delta(ey, syi, s);
        }
        pending_.push_back(p);
      }
      if (sample) {
        int64_t px = power(dx);
        int64_t p = ctl.dp ? rnd(px + power(dy), 1) : px;
        disp_pending_.push_back({m + 9, p});
      }
      windows_.push_back(w);
    }

    // dispersion
    if (!disp_pending_.empty() && disp_pending_.front().first == n) {
      disp_state_ = disp_state_ - rnd(disp_state_, 6) + disp_pending_.front().second;
      if (disp_count_ < 256) disp_count_++;
      disp_pending_.pop_front();
    }

    // stream map on window n-6
    if (map_pending_ && map_apply_beat_ == n) {
      map_swap_ = map_next_swap_;
      map_dx_ = map_next_dx_;
      map_dy_ = map_next_dy_;
      map_pending_ = false;
    }
    std::optional<BeatOut> out;
    if (n >= 6) {
      const Window w = windows_.front();
      windows_.pop_front();
      BeatOut o;
      o.side = w.side;
      std::array<Cplx, 10> ext_a, ext_b;
      ext_a[0] = hist_a_[0];
      ext_a[1] = hist_a_[1];
      ext_b[0] = hist_b_[0];
      ext_b[1] = hist_b_[1];
      for (int k = 0; k < kSym; k++) {
        ext_a[2 + k] = w.a[k];
        ext_b[2 + k] = w.b[k];
      }
      if (!w.dp) {
        o.x = w.a;
      } else {
        const int dx = map_dx_ > 2 ? 2 : map_dx_;
        const int dy = map_dy_ > 2 ? 2 : map_dy_;
        const auto& sx = map_swap_ ? ext_b : ext_a;
        const auto& sy = map_swap_ ? ext_a : ext_b;
        for (int k = 0; k < kSym; k++) {
          o.x[k] = sx[k + 2 - dx];
          o.y[k] = sy[k + 2 - dy];
        }
      }
      hist_a_ = {w.a[6], w.a[7]};
      hist_b_ = {w.b[6], w.b[7]};
      out = o;
    }

    n_++;
    return out;
  }

  uint32_t dispersion() const { return uint32_t(disp_state_ >> 6); }
  bool dispersion_valid() const { return disp_count_ >= 256; }
  const Taps& taps() const { return taps_; }
  long tap_saturations() const { return tap_saturations_; }

 private:
  struct Pending {
    int64_t apply_beat = 0;
    bool dp = false;
    std::array<std::array<Cplx, kTaps>, 4> delta{};
  };

  struct Window {
    std::array<Cplx, kSym> a{};
    std::array<Cplx, kSym> b{};
    bool dp = false;
    Side side;
  };

  static void mac(Cplx& acc, const Cplx& tap, const Cplx& s) {
    const int64_t cr = floor_shift(tap.re, 12);
    const int64_t ci = floor_shift(tap.im, 12);
    acc.re += cr * s.re - ci * s.im;
    acc.im += cr * s.im + ci * s.re;
  }

  static int64_t modulus(const Cplx& y) { return floor_shift(kR2 + 32 - (y.re * y.re + y.im * y.im), 6); }

  static Cplx error(const Cplx& y, int64_t d) { return {rnd(y.re * d, 8), rnd(y.im * d, 8)}; }

  static Cplx delta(const Cplx& e, const Cplx& w, int s) {
    const int64_t gr = e.re * w.re + e.im * w.im;
    const int64_t gi = e.im * w.re - e.re * w.im;
    return {rnd(gr, s), rnd(gi, s)};
  }

  static int64_t power(int64_t d) {
    const int64_t p = rnd(d * d, 8);
    return p > 65535 ? 65535 : p;
  }

  int64_t n_ = 0;
  Taps taps_{};
  std::array<Cplx, kT2> xb1_{}, xb2_{}, yb1_{}, yb2_{};
  std::array<Cplx, 3> xb3_{}, yb3_{};
  std::deque<bool> fade_hist_, slip_hist_;
  std::deque<Side> side_hist_;
  std::deque<Pending> pending_;
  std::deque<std::pair<int64_t, int64_t>> disp_pending_;
  std::deque<Window> windows_;
  bool map_swap_ = false;
  int map_dx_ = 0;
  int map_dy_ = 0;
  bool map_pending_ = false;
  int64_t map_apply_beat_ = 0;
  bool map_next_swap_ = false;
  int map_next_dx_ = 0;
  int map_next_dy_ = 0;
  std::array<Cplx, 2> hist_a_{}, hist_b_{};
  int64_t disp_state_ = 0;
  int disp_count_ = 0;
  long tap_saturations_ = 0;
};

}  // namespace eqref
