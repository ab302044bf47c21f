#pragma once

// reference of nsy_pol written from doc/units/nsy_pol.rst, stepped once per
// accepted beat

#include <cmath>
#include <cstdint>
#include <vector>

namespace pol_ref {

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

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
};

struct Beat {
  Cplx x[16];
  Cplx y[16];
  uint16_t tag = 0;
  uint8_t didx = 0;
  bool marker = false;
  bool fade = false;
};

struct Cfg {
  bool sp = true;
  unsigned acc_log2 = 5;
  unsigned acc_stride = 0;
  unsigned lpf_shift = 2;
  unsigned alpha_min = 0;
};

struct Sts {
  unsigned alpha = 0;
  unsigned phi = 0;
  bool phi_frozen = false;
  bool lag_valid = false;
  int64_t lag_re = 0;
  int64_t lag_im = 0;
};

class Model {
 public:
  explicit Model(const Cfg& cfg) : cfg_(cfg) {
    shift_win_ = cfg.lpf_shift;
    for (int i = 0; i <= 256; ++i) table_[i] = std::lround(32767.0 * std::sin(2.0 * M_PI * i / 1024.0));
    for (int i = 0; i < 16; ++i) atan_[i] = std::lround(std::atan(std::ldexp(1.0, -i)) * 1048576.0 / (2.0 * M_PI));
    double k = 1.0;
    for (int i = 0; i < 16; ++i) k *= std::sqrt(1.0 + std::ldexp(1.0, -2 * i));
    inv_gain_ = std::lround(32768.0 / k);
    acc_ = cfg.acc_log2 < 5 ? 5 : cfg.acc_log2;
  }

  int64_t sinL(unsigned v) const {
    unsigned p = ((v + 32u) >> 6) & 1023u;
    unsigned q = p >> 8, i = p & 255u;
    switch (q) {
      case 0: return table_[i];
      case 1: return table_[256 - i];
      case 2: return -table_[i];
      default: return -table_[256 - i];
    }
  }
  int64_t cosL(unsigned v) const { return sinL((v + 16384u) & 0xffffu); }

  // one accepted beat with the freeze and fade arriving with it; returns
  // whether an output beat is presented in the following cycle
  // lpf_shift may change during a run, a window samples it with beat e + 5
  void set_lpf_shift(unsigned value) { cfg_.lpf_shift = value; }

  bool step(const Beat& in, bool freeze, const Fade& fade, Beat& out, Sts& sts) {
    const int64_t k = k_++;
    in_.push_back(in);

    // restore load from the request of the previous beat
    bool restore_load = restore_pending_;
    restore_pending_ = false;
    if (restore_load) {
      if (restore_found_) {
        for (int q = 0; q < 4; ++q) filt_[q] = restore_entry_.filt[q];
        theta_ = restore_entry_.theta;
        phi_ = restore_entry_.phi;
        frozen_ = restore_entry_.frozen;
      }
      step_ = 0;
    }

    // window sums of beat k - 4
    bool start = false;
    if (k >= 4) {
      int64_t n = k - 4;
      int64_t N = int64_t{1} << acc_;
      bool first = (n % N) == 0;
      bool last = (n % N) == N - 1;
      bool masked = tag_in_fade(fade, in_[n].tag);
      int64_t part[4] = {0, 0, 0, 0};
      if (!masked) beat_sums(in_[n], part);
      bool taint_now = masked || restore_load;
      taint_ = first ? taint_now : (taint_ || taint_now);
      for (int q = 0; q < 4; ++q) wacc_[q] = (first ? 0 : wacc_[q]) + part[q];
      if (last) {
        for (int q = 0; q < 4; ++q) wsum_[q] = wacc_[q];
        win_tag_ = in_[n].tag;
        start = !taint_ && !freeze;
      }
    }

    // restore request, chooses from the history before this beat's write
    if (fade.active && !fade_prev_) {
      restore_pending_ = true;
      restore_found_ = false;
      for (int age = 0; age < 8 && !restore_found_; ++age) {
        int index = (wr_ + 8 - 1 - age) % 8;
        if (!hist_[index].valid) continue;
        uint16_t distance = uint16_t(fade.onset - 1 - hist_[index].tag);
        if ((distance & 0x8000) == 0) {
          restore_found_ = true;
          restore_entry_ = hist_[index];
        }
      }
    }
    fade_prev_ = fade.active;

    // estimate step
    if (!restore_load && step_ != 0) {
      run_step(step_);
      step_ = step_ == 26 ? 0 : step_ + 1;
    }
    if (!restore_load && start) step_ = 1;
    theta_after_.push_back(theta_);
    phi_after_.push_back(phi_);

    // output beat k - 2 with the weights of the angles after beat k - 4
    bool valid = k >= 2;
    if (valid) {
      int64_t m = k - 2;
      unsigned th = m >= 2 ? theta_after_[m - 2] : 0;
      unsigned ph = m >= 2 ? phi_after_[m - 2] : 0;
      int64_t wx, wyr, wyi, alpha;
      weights(th, ph, wx, wyr, wyi, alpha);
      out = in_[m];
      out.fade = tag_in_fade(fade, out.tag);
      if (cfg_.sp) {
        for (int s = 0; s < 16; ++s) {
          const Cplx& x = in_[m].x[s];
          const Cplx& y = in_[m].y[s];
          out.x[s].re = sat(rnd(wx * x.re + wyr * y.re - wyi * y.im, 15), 10);
          out.x[s].im = sat(rnd(wx * x.im + wyr * y.im + wyi * y.re, 15), 10);
          out.y[s] = Cplx{};
        }
      }
      outs_.push_back(out);
    }

    // lag-one sums: output beat m is added at beat m + 6
    sts = Sts{};
    if (lag_done_) {
      sts.lag_valid = true;
      sts.lag_re = sat(rnd(lag_sum_[0], acc_), 32);
      sts.lag_im = sat(rnd(lag_sum_[1], acc_), 32);
    }
    lag_done_ = false;
    if (k >= 6) {
      int64_t m = k - 6;
      int64_t N = int64_t{1} << acc_;
      bool first = (m % N) == 0;
      int64_t re = 0, im = 0;
      for (int s = 0; s < 16; ++s) {
        Cplx a = outs_[m].x[s];
        Cplx b = s > 0 ? outs_[m].x[s - 1] : (m > 0 ? outs_[m - 1].x[15] : Cplx{});
        re += a.re * b.re + a.im * b.im;
        im += a.im * b.re - a.re * b.im;
      }
      lag_acc_[0] = (first ? 0 : lag_acc_[0]) + re;
      lag_acc_[1] = (first ? 0 : lag_acc_[1]) + im;
      lag_faded_ = (!first && lag_faded_) || outs_[m].fade;
      if ((m % N) == N - 1) {
        lag_sum_[0] = lag_acc_[0];
        lag_sum_[1] = lag_acc_[1];
        lag_done_ = !lag_faded_;
      }
    }

    unsigned th = k >= 2 ? theta_after_[k - 2] : 0;
    unsigned ph = k >= 2 ? phi_after_[k - 2] : 0;
    int64_t wx, wyr, wyi, alpha;
    weights(th, ph, wx, wyr, wyi, alpha);
    sts.alpha = unsigned(alpha);
    sts.phi = phi_;
    sts.phi_frozen = frozen_;
    return valid;
  }

  unsigned theta() const { return theta_; }

 private:
  struct Entry {
    bool valid = false;
    uint16_t tag = 0;
    unsigned theta = 0;
    unsigned phi = 0;
    bool frozen = false;
    int64_t filt[4] = {0, 0, 0, 0};
  };

  void weights(unsigned th, unsigned ph, int64_t& wx, int64_t& wyr, int64_t& wyi, int64_t& alpha) const {
    unsigned h = ((th + 1u) >> 1) & 0xffffu;
    int64_t cw = cosL(h), sw = sinL(h), cp = cosL(ph), sp = sinL(ph);
    wx = cw;
    wyr = rnd(sw * cp, 15);
    wyi = rnd(-(sw * sp), 15);
    alpha = rnd(cw * cw, 15);
  }

  void beat_sums(const Beat& b, int64_t* part) const {
    unsigned stride = 1u << cfg_.acc_stride;
    for (unsigned s = 0; s < 16; s += stride) {
      const Cplx& x = b.x[s];
      const Cplx& y = b.y[s];
      part[0] += x.re * x.re + x.im * x.im;
      part[1] += y.re * y.re + y.im * y.im;
      part[2] += y.re * x.re + y.im * x.im;
      part[3] += y.im * x.re - y.re * x.im;
    }
  }

  void cordic_load(int64_t x0, int64_t y0) {
    if (x0 < 0) {
      cx_ = -x0;
      cy_ = -y0;
      cz_ = 1 << 19;
    } else {
      cx_ = x0;
      cy_ = y0;
      cz_ = 0;
    }
  }

  void cordic_iter(int i) {
    int64_t x = cx_, y = cy_;
    if (y >= 0) {
      cx_ = x + shr(y, i);
      cy_ = y - shr(x, i);
      cz_ = (cz_ + atan_[i]) & 0xfffff;
    } else {
      cx_ = x - shr(y, i);
      cy_ = y + shr(x, i);
      cz_ = (cz_ - atan_[i]) & 0xfffff;
    }
  }

  unsigned angle() const { return unsigned(((cz_ + 8) >> 4) & 0xffff); }

  void run_step(unsigned s) {
    if (s == 1) {
      for (int q = 0; q < 4; ++q) mean_[q] = rnd(wsum_[q], acc_);
      shift_win_ = cfg_.lpf_shift;
    } else if (s == 2) {
      for (int q = 0; q < 4; ++q) err_[q] = mean_[q] * 65536 - filt_[q];
    } else if (s == 3) {
      for (int q = 0; q < 4; ++q) filt_[q] += rnd(err_[q], shift_win_);
    } else if (s == 4) {
      cordic_load(rnd(filt_[2], 16), rnd(filt_[3], 16));
      d_ = rnd(filt_[0], 16) - rnd(filt_[1], 16);
    } else if (s >= 5 && s <= 12) {
      cordic_iter(2 * (s - 5));
      cordic_iter(2 * (s - 5) + 1);
    } else if (s == 13) {
      phi_n_ = angle();
      c_ = rnd(cx_ * inv_gain_, 15);
    } else if (s == 14) {
      cordic_load(d_, 2 * c_);
    } else if (s >= 15 && s <= 22) {
      cordic_iter(2 * (s - 15));
      cordic_iter(2 * (s - 15) + 1);
    } else if (s == 23) {
      theta_n_ = angle();
    } else if (s == 24) {
      unsigned h = ((theta_n_ + 1u) >> 1) & 0xffffu;
      cn_ = cosL(h);
      sn_ = sinL(h);
    } else if (s == 25) {
      alpha_n_ = rnd(cn_ * cn_, 15);
      beta_n_ = rnd(sn_ * sn_, 15);
    } else if (s == 26) {
      bool frz = (alpha_n_ < beta_n_ ? alpha_n_ : beta_n_) < int64_t(cfg_.alpha_min);
      theta_ = theta_n_;
      if (!frz) phi_ = phi_n_;
      frozen_ = frz;
      Entry& e = hist_[wr_];
      e.valid = true;
      e.tag = win_tag_;
      e.theta = theta_;
      e.phi = phi_;
      e.frozen = frz;
      for (int q = 0; q < 4; ++q) e.filt[q] = filt_[q];
      wr_ = (wr_ + 1) % 8;
    }
  }

  Cfg cfg_;
  unsigned shift_win_;
  unsigned acc_;
  int64_t table_[257];
  int64_t atan_[16];
  int64_t inv_gain_;
  int64_t k_ = 0;
  std::vector<Beat> in_;
  std::vector<Beat> outs_;
  std::vector<unsigned> theta_after_, phi_after_;

  int64_t wacc_[4] = {0, 0, 0, 0};
  int64_t wsum_[4] = {0, 0, 0, 0};
  bool taint_ = false;
  uint16_t win_tag_ = 0;
  unsigned step_ = 0;
  int64_t mean_[4] = {0, 0, 0, 0};
  int64_t filt_[4] = {0, 0, 0, 0};
  int64_t err_[4] = {0, 0, 0, 0};
  int64_t d_ = 0, c_ = 0;
  int64_t cx_ = 0, cy_ = 0, cz_ = 0;
  unsigned phi_n_ = 0, theta_n_ = 0;
  int64_t cn_ = 0, sn_ = 0, alpha_n_ = 0, beta_n_ = 0;
  unsigned theta_ = 0, phi_ = 0;
  bool frozen_ = false;

  Entry hist_[8];
  int wr_ = 0;
  bool fade_prev_ = false;
  bool restore_pending_ = false;
  bool restore_found_ = false;
  Entry restore_entry_;

  int64_t lag_acc_[2] = {0, 0};
  int64_t lag_sum_[2] = {0, 0};
  bool lag_done_ = false;
  bool lag_faded_ = false;
};

}  // namespace pol_ref
