// reference model of nsy_eq, written from doc/units/nsy_eq.rst
#pragma once

#include <array>
#include <cmath>
#include <cstdint>
#include <cstdlib>
#include <deque>
#include <iterator>
#include <optional>
#include <vector>

namespace eqref {

constexpr int kT2 = 16;
constexpr int kSym = 8;
constexpr int kTaps = 7;
constexpr int kWin = 21;
constexpr int64_t kR2 = 65536;
constexpr int64_t kAccMax = (1 << 23) - 1;
constexpr int64_t kAccUnity = 1 << 21;
// start set of hxx and hyy as coefficients, accumulator = coefficient * 2^12
constexpr std::array<int64_t, kTaps> kStart = {-47, -18, 172, 295, 172, -18, -47};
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
  bool qpsk = false;
  int snr = 0;
  // carrier pulses that arrived in cycles before this one
  long cfe_count = 0;
  long cpe_count = 0;
  // load of the staging buffer applied with this beat
  bool load = false;
  bool cma_en = false;
  bool dd_en = false;
  bool dd_lms = false;
  bool freeze = false;
  bool ortho = false;
  bool dd_wait = false;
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
  bool reload = false;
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
    taps_ = start();
    cfe_.clear();
    cpe_.clear();
    cand_.clear();
    done_.clear();
    counts_.clear();
    hold_ = 0;
    settle_ = 64;
    track_a_ = track_b_ = track_next_a_ = track_next_b_ = 0;
    drift_a_ = drift_b_ = 0;
    track_step_a_ = track_step_b_ = false;
    dd_active_ = false;
    dd_step_ = 0;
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
    prev_a7_ = {};
    prev_b7_ = {};
    stat_a_ = {};
    stat_b_ = {};
    stat_pending_.clear();
    sep_wait_.clear();
    degen_ = {};
    degen_pending_.clear();
    reload_beat_ = -1;
    reload_last_ = false;
    reload_event_ = false;
    reload_windows_.clear();
  }

  static Taps start() {
    Taps t{};
    for (int i = 0; i < kTaps; i++) {
      t[XX][i].re = kStart[i] * 4096;
      t[YY][i].re = kStart[i] * 4096;
    }
    return t;
  }

  void cfe_pulse(uint32_t phase, uint32_t step) { cfe_.push_back({phase & 0xffff, step & 0xffff}); }
  void cpe_pulse(uint32_t x, uint32_t y) { cpe_.push_back({x & 0xffff, y & 0xffff}); }
  void set_staging(const Taps& t) { staging_ = t; }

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

    // status from window n-7, before a load of this beat
    status(n - 7);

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
    if (ctl.ortho || (reload_beat_ == n && ctl.cma_en)) {
      for (int i = 0; i < kTaps; i++) {
        taps_[YY][i] = {old[XX][kTaps - 1 - i].re, -old[XX][kTaps - 1 - i].im};
        taps_[YX][i] = {-old[XY][kTaps - 1 - i].re, old[XY][kTaps - 1 - i].im};
      }
    }
    // one report per run of reloading beats, the mark on the first window with the new row
    const bool reloaded = (ctl.ortho || (reload_beat_ == n && ctl.cma_en)) && !ctl.load;
    reload_event_ = reloaded && !reload_last_;
    if (reload_event_) reloads_++;
    if (reload_event_ && n >= 1) reload_windows_.push_back(n - 1);
    reload_last_ = reloaded;
    if (ctl.load) {
      taps_ = staging_;
      pending_.clear();
      sep_wait_.clear();
      for (auto& c : cand_) c.killed = true;
      for (auto& c : done_) c.killed = true;
      // statistics of windows computed with the old taps are dropped
      stat_a_ = {};
      stat_b_ = {};
      stat_pending_.clear();
      degen_pending_.clear();
    }

    // degenerate detector, tested on the states before this beat
    bool degen_hit = false;
    for (const auto& d : degen_) {
      if (std::llabs(d.re) + std::llabs(d.im) >= (int64_t(1) << 21)) degen_hit = true;
    }
    while (!degen_pending_.empty() && degen_pending_.front().beat < n) degen_pending_.pop_front();
    if (ctl.load || !ctl.cma_en) {
      degen_ = {};
      reload_beat_ = -1;
    } else if (degen_hit) {
      degen_ = {};
      reload_beat_ = n + 1;
      degens_++;
    } else if (!degen_pending_.empty() && degen_pending_.front().beat == n) {
      for (int k = 0; k < 3; k++) {
        degen_[k].re = degen_[k].re - rnd(degen_[k].re, 6) + degen_pending_.front().cross[k].re;
        degen_[k].im = degen_[k].im - rnd(degen_[k].im, 6) + degen_pending_.front().cross[k].im;
      }
    }
    while (!degen_pending_.empty() && degen_pending_.front().beat <= n) degen_pending_.pop_front();
    counts_.push_back({ctl.cfe_count, ctl.cpe_count});

    // DD hold, with a map change applied with this beat, a request that repeats the map gives none
    const bool map_change = map_pending_ && map_apply_beat_ == n &&
                            (map_next_swap_ != map_swap_ || map_next_dx_ != map_dx_ || map_next_dy_ != map_dy_);
    const bool trigger = in.side.marker || in.side.slip || side.fade || map_change || reloaded;
    const bool dd_held = trigger || hold_ != 0;
    const bool settling = settle_ != 0;
    const bool dd_setting = ctl.dd_en && !ctl.cma_en && ctl.dd_lms && !ctl.dd_wait;
    // a fade or a reload starts a new settle, which waits for the hold
    if (!dd_setting || side.fade || reloaded) settle_ = 64;
    else if (settle_ != 0 && !trigger && hold_ == 0) settle_--;
    if (trigger) hold_ = 49;
    else if (hold_ != 0) hold_--;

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

      // DD setting unless cma_en is high
      const bool dd = dd_setting;
      const int dd_s = (ctl.dd_lms && !ctl.dd_wait) ? std::min(ctl.dd_step + snr_offset(ctl.snr), 31) : ctl.dd_step;
      const int s = ctl.cma_en ? ctl.step : dd_s;
      const int d = ctl.cma_en ? ctl.decim : ctl.dd_decim;
      const bool selected = (m & ((int64_t(1) << ctl.decim) - 1)) == 0;
      const bool update_selected = (m & ((int64_t(1) << d) - 1)) == 0;
      const bool held = fade_hist_.front() || fade_hist_.back() || slip_hist_.front() || slip_hist_.back();
      const bool sample = selected && !held;
      const bool enabled = ctl.cma_en || ctl.dd_en;
      const bool track = update_selected && !held && enabled && dd && !dd_held;
      const bool update = update_selected && !held && enabled && !(dd && (dd_held || settling));
      const int lane = ctl.lane;
      const Cplx before_a = lane == 0 ? prev_a7_ : w.a[lane - 1];
      const Cplx before_b = lane == 0 ? prev_b7_ : w.b[lane - 1];
      prev_a7_ = w.a[7];
      prev_b7_ = w.b[7];
      const bool dual_bpsk = ctl.dp && !ctl.qpsk;
      if (dual_bpsk && sample) {
        stat_pending_.push_back({m + 8, lag(w.a[lane], before_a), lag(w.b[lane], before_b)});
      }
      if (ctl.dp && ctl.cma_en && sample) {
        Degen dg;
        dg.beat = m + 7;
        dg.cross[0] = cross(w.a[lane], w.b[lane]);
        dg.cross[1] = cross(w.a[lane], before_b);
        dg.cross[2] = cross(before_a, w.b[lane]);
        degen_pending_.push_back(dg);
      }
      const int64_t dx = modulus(w.a[lane]);
      const int64_t dy = modulus(w.b[lane]);
      Cand c;
      c.m = m;
      c.dp = ctl.dp;
      c.qpsk = ctl.qpsk;
      c.dd = dd;
      c.cma = ctl.cma_en;
      c.chosen = update_selected && enabled;
      c.update = update;
      c.track = track;
      c.refresh = dd && dd_held && settling;
      c.step = s;
      c.ya = w.a[lane];
      c.yb = w.b[lane];
      c.ya_before = before_a;
      c.yb_before = before_b;
      c.dual_bpsk = dual_bpsk;
      const int ddx = map_dx_;
      const int ddy = map_dy_;
      c.swap = ctl.dp && map_swap_;
      c.pos_a = lane + (ctl.dp ? (map_swap_ ? ddy : ddx) : 0);
      c.pos_b = lane + (ctl.dp ? (map_swap_ ? ddx : ddy) : 0);
      for (int i = 0; i < kTaps; i++) {
        c.wx[i] = wx[2 * lane + i];
        c.wy[i] = wy[2 * lane + i];
      }
      cand_.push_back(c);
      if (sample) {
        int64_t px = power(dx);
        int64_t p = ctl.dp ? rnd(px + power(dy), 1) : px;
        disp_pending_.push_back({m + 9, p});
      }
      windows_.push_back(w);
    }

    // updates from window n-4, whose phase lookups were made with beats n-1 and n, then the
    // tracker steps of window n-7, which the lookups of this beat do not see yet
    track_load_ = false;
    finalize(n - 4);
    if (track_load_) {
      track_a_ = track_load_a_;
      track_b_ = track_load_b_;
      drift_a_ = 0;
      drift_b_ = 0;
    } else {
      // the second integrator uses its value before this step
      if (track_step_a_) {
        track_a_ = (track_a_ + track_next_a_ + drift_a_) & 0xffffff;
        drift_a_ = wrap24(drift_a_ + rnd(track_next_a_, 6));
      }
      if (track_step_b_) {
        track_b_ = (track_b_ + track_next_b_ + drift_b_) & 0xffffff;
        drift_b_ = wrap24(drift_b_ + rnd(track_next_b_, 6));
      }
    }
    track_step_a_ = track_step_b_ = false;
    track_next_a_ = 0;
    track_next_b_ = 0;

    // separation term of window n-6, with the statistic before this beat
    while (!sep_wait_.empty() && sep_wait_.front().m <= n - 6) {
      Cand c = sep_wait_.front();
      sep_wait_.pop_front();
      if (c.m != n - 6) continue;
      c.ea = separate(c.ea, c.ya, c.ya_before, stat_a_);
      c.eb = separate(c.eb, c.yb, c.yb_before, stat_b_);
      queue_update(c);
    }
    while (!stat_pending_.empty() && stat_pending_.front().beat < n) stat_pending_.pop_front();
    if (!stat_pending_.empty() && stat_pending_.front().beat == n) {
      const StatSample& q = stat_pending_.front();
      stat_a_ = {stat_a_.re - rnd(stat_a_.re, 6) + q.a.re, stat_a_.im - rnd(stat_a_.im, 6) + q.a.im};
      stat_b_ = {stat_b_.re - rnd(stat_b_.re, 6) + q.b.re, stat_b_.im - rnd(stat_b_.im, 6) + q.b.im};
      stat_pending_.pop_front();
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
      std::array<Cplx, 11> ext_a, ext_b;
      for (int k = 0; k < 3; k++) {
        ext_a[k] = hist_a_[k];
        ext_b[k] = hist_b_[k];
      }
      for (int k = 0; k < kSym; k++) {
        ext_a[3 + k] = w.a[k];
        ext_b[3 + k] = w.b[k];
      }
      if (!w.dp) {
        o.x = w.a;
      } else {
        const auto& sx = map_swap_ ? ext_b : ext_a;
        const auto& sy = map_swap_ ? ext_a : ext_b;
        for (int k = 0; k < kSym; k++) {
          o.x[k] = sx[k + 3 - map_dx_];
          o.y[k] = sy[k + 3 - map_dy_];
        }
      }
      hist_a_ = {w.a[5], w.a[6], w.a[7]};
      hist_b_ = {w.b[5], w.b[6], w.b[7]};
      while (!reload_windows_.empty() && reload_windows_.front() < n - 6) reload_windows_.pop_front();
      o.reload = w.dp && !reload_windows_.empty() && reload_windows_.front() == n - 6;
      out = o;
    }

    n_++;
    return out;
  }

  bool dd_active() const { return dd_active_; }
  // y row reload of the last step, shown in the status of the next cycle
  bool reload_event() const { return reload_event_; }
  long reloads() const { return reloads_; }
  int dd_step() const { return dd_step_; }
  long dd_updates() const { return dd_updates_; }
  uint32_t dispersion() const { return uint32_t(disp_state_ >> 6); }
  bool dispersion_valid() const { return disp_count_ >= 256; }
  const Taps& taps() const { return taps_; }
  long tap_saturations() const { return tap_saturations_; }
  long degens() const { return degens_; }
  int64_t degen_level() const {
    int64_t level = 0;
    for (const auto& d : degen_) level = std::max<int64_t>(level, std::llabs(d.re) + std::llabs(d.im));
    return level;
  }

 private:
  struct Pending {
    int64_t apply_beat = 0;
    bool dp = false;
    std::array<std::array<Cplx, kTaps>, 4> delta{};
  };

  struct Cand {
    int64_t m = 0;
    bool dp = false, qpsk = false, dd = false, chosen = false, update = false, track = false, killed = false;
    bool refresh = false;
    bool swap = false;
    int pos_a = 0, pos_b = 0;
    int step = 0;
    Cplx ya, yb, ea, eb, ya_before, yb_before;
    bool dual_bpsk = false;
    bool cma = false;
    int64_t track_a = 0, track_b = 0;
    std::array<Cplx, kTaps> wx{}, wy{};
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

  static int snr_offset(int snr) {
    if (snr >= 4096) return 0;
    if (snr >= 2048) return 1;
    if (snr >= 1024) return 2;
    if (snr >= 512) return 3;
    return 4;
  }

  // quadrant table on the 257-entry sine table of amplitude 2047
  static std::pair<int64_t, int64_t> table(int p) {
    static std::array<int64_t, 257> sine = [] {
      std::array<int64_t, 257> t{};
      for (int i = 0; i <= 256; i++) t[i] = int64_t(std::floor(2047.0 * std::sin(M_PI * i / 512.0) + 0.5));
      return t;
    }();
    const int h = (p >> 8) & 3;
    const int i = p & 255;
    switch (h) {
      case 0: return {sine[256 - i], sine[i]};
      case 1: return {-sine[i], sine[256 - i]};
      case 2: return {-sine[256 - i], -sine[i]};
      default: return {sine[i], -sine[256 - i]};
    }
  }

  static Cplx dd_error(const Cplx& y, uint32_t theta, bool qpsk, int64_t& track) {
    const int p = int(((theta + 32) & 0xffff) >> 6);
    const auto [c, s] = table(p);
    const int64_t zr = y.re * c + y.im * s;
    const int64_t zi = y.im * c - y.re * s;
    // phase detector Im(z conj(sign(z))) and the tracker step
    int64_t detect = zr >= 0 ? zi : -zi;
    if (qpsk) detect -= zi >= 0 ? zr : -zr;
    track = rnd(detect, 1);
    const auto [u, v] = table(qpsk ? (p + 128) & 1023 : p);
    const Cplx a{rnd(u, 3), rnd(v, 3)};
    Cplx pt;
    if (!qpsk) {
      pt = zr >= 0 ? a : Cplx{-a.re, -a.im};
    } else if (zr >= 0 && zi >= 0) {
      pt = a;
    } else if (zr < 0 && zi >= 0) {
      pt = {-a.im, a.re};
    } else if (zr < 0) {
      pt = {-a.re, -a.im};
    } else {
      pt = {a.im, -a.re};
    }
    return {8 * (pt.re - y.re), 8 * (pt.im - y.im)};
  }

  void finalize(int64_t j) {
    if (j < 0) return;
    while (!cand_.empty() && cand_.front().m < j) cand_.pop_front();
    if (cand_.empty() || cand_.front().m != j) return;
    Cand& c = cand_.front();
    // cfe pulse j-15 looked up with beat j+3, cpe pulse j-33 with beat j+4
    const long cfe_count = counts_[size_t(j + 3)].first;
    const long cpe_count = counts_[size_t(j + 4)].second;
    const long cfe_lag = cfe_count - 1 - (j - 15);
    const long cpe_lag = cpe_count - 1 - (j - 33);
    const bool cfe_ok = j >= 15 && cfe_lag >= 0 && cfe_lag < 8;
    const bool cpe_ok = j >= 33 && cpe_lag >= 0 && cpe_lag < 8;
    if ((!c.dd || c.refresh) && cpe_ok) {
      const auto& v = cpe_[size_t(j - 33)];
      track_load_ = true;
      track_load_a_ = int64_t(c.swap ? v.second : v.first) << 8;
      track_load_b_ = int64_t(c.swap ? v.first : v.second) << 8;
    }
    if (c.track && !c.killed) {
      if (!cfe_ok) {
        c.update = false;
        c.track = false;
      } else {
        const auto& f = cfe_[size_t(j - 15)];
        const uint32_t ta = uint32_t(f.first + (120 + c.pos_a) * f.second + (track_a_ >> 8)) & 0xffff;
        const uint32_t tb = uint32_t(f.first + (120 + c.pos_b) * f.second + (track_b_ >> 8)) & 0xffff;
        c.ea = dd_error(c.ya, ta, c.qpsk, c.track_a);
        c.eb = dd_error(c.yb, tb, c.qpsk, c.track_b);
      }
    } else if (c.update && !c.dd) {
      c.ea = error(c.ya, modulus(c.ya));
      c.eb = error(c.yb, modulus(c.yb));
    }
    if (c.update && !c.killed) {
      // a DP-BPSK window in the CMA setting waits for the statistic of beat j+6
      if (c.dual_bpsk && c.cma) {
        sep_wait_.push_back(c);
      } else {
        queue_update(c);
      }
    }
    done_.push_back(c);
    cand_.pop_front();
  }

  void queue_update(const Cand& c) {
    Pending p;
    p.apply_beat = c.m + (c.dual_bpsk ? 11 : 10);
    p.dp = c.dp;
    for (int i = 0; i < kTaps; i++) {
      p.delta[XX][i] = delta(c.ea, c.wx[i], c.step);
      p.delta[XY][i] = delta(c.ea, c.wy[i], c.step);
      p.delta[YX][i] = delta(c.eb, c.wx[i], c.step);
      p.delta[YY][i] = delta(c.eb, c.wy[i], c.step);
    }
    auto at = pending_.end();
    while (at != pending_.begin() && std::prev(at)->apply_beat > p.apply_beat) --at;
    pending_.insert(at, p);
    if (c.dd) dd_updates_++;
  }

  static Cplx square(const Cplx& u) { return {rnd(u.re * u.re - u.im * u.im, 8), rnd(2 * u.re * u.im, 8)}; }

  // l = sq(y) conj(sq(y'))
  static Cplx lag(const Cplx& y, const Cplx& before) {
    const Cplx s = square(y);
    const Cplx t = square(before);
    return {s.re * t.re + s.im * t.im, s.im * t.re - s.re * t.im};
  }

  static Cplx cross(const Cplx& a, const Cplx& b) { return {a.re * b.re + a.im * b.im, a.im * b.re - a.re * b.im}; }

  static Cplx separate(const Cplx& e, const Cplx& y, const Cplx& before, const Cplx& stat) {
    const Cplx l = lag(y, before);
    // the term is off once |m|, as max + min/2, reaches 2^15
    const int64_t mr = std::llabs(rnd(stat.re, 6));
    const int64_t mi = std::llabs(rnd(stat.im, 6));
    const int64_t mag = mr > mi ? mr + (mi >> 1) : mi + (mr >> 1);
    if (mag >= 32768) return e;
    // l less the mean rnd(Qs, 6), projected on the axis nearest to Qs
    const Cplx d{l.re - rnd(stat.re, 6), l.im - rnd(stat.im, 6)};
    int64_t proj;
    if (stat.re >= std::llabs(stat.im)) {
      proj = d.im;
    } else if (-stat.re > std::llabs(stat.im)) {
      proj = -d.im;
    } else if (stat.im > std::llabs(stat.re)) {
      proj = -d.re;
    } else {
      proj = d.re;
    }
    const int64_t v = rnd(proj, 8);
    return {sat(e.re + rnd(y.im * v, 4), 16383), sat(e.im + rnd(-y.re * v, 4), 16383)};
  }

  // status of window j with beat j+7, counting loads up to beat j+6
  void status(int64_t j) {
    while (!done_.empty() && done_.front().m < j) done_.pop_front();
    if (done_.empty() || done_.front().m != j) return;
    const Cand& c = done_.front();
    if (c.chosen) {
      dd_active_ = c.update && c.dd && !c.killed;
      if (c.dd) dd_step_ = c.step;
    }
    if (c.track && !c.killed) {
      track_step_a_ = true;
      track_next_a_ = c.track_a;
      if (c.dp) {
        track_step_b_ = true;
        track_next_b_ = c.track_b;
      }
    }
    done_.pop_front();
  }

  static int64_t power(int64_t d) {
    const int64_t p = rnd(d * d, 8);
    return p > 65535 ? 65535 : p;
  }

  int64_t n_ = 0;
  Taps taps_{};
  Taps staging_{};
  std::vector<std::pair<uint32_t, uint32_t>> cfe_, cpe_;
  std::deque<Cand> cand_, done_;
  std::vector<std::pair<long, long>> counts_;
  int hold_ = 0;
  int settle_ = 64;
  int64_t track_a_ = 0, track_b_ = 0, track_next_a_ = 0, track_next_b_ = 0;
  bool track_load_ = false;
  bool track_step_a_ = false, track_step_b_ = false;
  int64_t drift_a_ = 0, drift_b_ = 0;
  static int64_t wrap24(int64_t v) {
    v &= 0xffffff;
    return v >= 0x800000 ? v - 0x1000000 : v;
  }
  int64_t track_load_a_ = 0, track_load_b_ = 0;
  bool dd_active_ = false;
  int dd_step_ = 0;
  long dd_updates_ = 0;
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
  std::array<Cplx, 3> hist_a_{}, hist_b_{};
  int64_t disp_state_ = 0;
  int disp_count_ = 0;
  long tap_saturations_ = 0;
  struct StatSample {
    int64_t beat = 0;
    Cplx a, b;
  };
  struct Degen {
    int64_t beat = 0;
    std::array<Cplx, 3> cross{};
  };
  Cplx prev_a7_{}, prev_b7_{};
  Cplx stat_a_{}, stat_b_{};
  std::deque<StatSample> stat_pending_;
  std::deque<Cand> sep_wait_;
  std::array<Cplx, 3> degen_{};
  std::deque<Degen> degen_pending_;
  int64_t reload_beat_ = -1;
  bool reload_last_ = false;
  bool reload_event_ = false;
  long reloads_ = 0;
  std::deque<int64_t> reload_windows_;
  long degens_ = 0;
};

}  // namespace eqref
