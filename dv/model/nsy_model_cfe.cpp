#include "nsy_model_cfe.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdlib>

namespace nsy_model {

const std::array<int32_t, 257>& sine_table() {
  static const std::array<int32_t, 257> table = [] {
    std::array<int32_t, 257> values{};
    for (int i = 0; i <= 256; ++i)
      values[i] = static_cast<int32_t>(std::floor(2047.0 * std::sin(M_PI * i / 512.0) + 0.5));
    return values;
  }();
  return table;
}

MPower mth_power(const Cplx& z, bool qpsk) {
  const int64_t a = z.re;
  const int64_t b = z.im;
  const int64_t qr = a * a - b * b;
  const int64_t qi = 2 * a * b;
  MPower w;
  if (!qpsk) {
    w.re = rnd(qr, 4);
    w.im = rnd(qi, 4);
  } else {
    const int64_t ur = rnd(qr, 7);
    const int64_t ui = rnd(qi, 7);
    w.re = sat(rnd(ur * ur - ui * ui, 6), 16);
    w.im = sat(rnd(2 * ur * ui, 6), 16);
  }
  return w;
}

// z^2 / 2^4 or z^4 / 2^20 rounded once, without the intermediate rounding and saturation
MPower mth_power_float(const Cplx& z, bool qpsk) {
  const std::complex<double> v(z.re, z.im);
  const std::complex<double> w = qpsk ? (v * v) * (v * v) / 1048576.0 : v * v / 16.0;
  MPower out;
  out.re = std::llround(w.real());
  out.im = std::llround(w.imag());
  return out;
}

int64_t angle_float(int64_t sum_re, int64_t sum_im, unsigned angle_bits) {
  if (sum_re == 0 && sum_im == 0) return 0;
  const double turns = std::atan2(static_cast<double>(sum_im), static_cast<double>(sum_re)) / (2.0 * M_PI);
  return wrap(std::llround(std::ldexp(turns, static_cast<int>(angle_bits))), angle_bits);
}

Cplx derotate_float(const Cplx& z, double turns) {
  const std::complex<double> v = std::complex<double>(z.re, z.im) * std::polar(1.0, -2.0 * M_PI * turns);
  Cplx out;
  out.re = static_cast<int16_t>(sat(std::llround(v.real()), 10));
  out.im = static_cast<int16_t>(sat(std::llround(v.imag()), 10));
  return out;
}

Cplx derotate(const Cplx& z, unsigned phase10) {
  const std::array<int32_t, 257>& table = sine_table();
  const unsigned quadrant = (phase10 >> 8) & 3;
  const unsigned offset = phase10 & 255;
  int64_t c = 0;
  int64_t s = 0;
  switch (quadrant) {
    case 0:
      c = table[256 - offset];
      s = table[offset];
      break;
    case 1:
      c = -table[offset];
      s = table[256 - offset];
      break;
    case 2:
      c = -table[256 - offset];
      s = -table[offset];
      break;
    default:
      c = table[offset];
      s = -table[256 - offset];
      break;
  }
  const int64_t a = z.re;
  const int64_t b = z.im;
  Cplx out;
  out.re = static_cast<int16_t>(sat(rnd(a * c + b * s, 11), 10));
  out.im = static_cast<int16_t>(sat(rnd(b * c - a * s, 11), 10));
  return out;
}

void Cfe::reset() {
  beat_ = 0;
  freq_ = 0;
  theta_ = 0;
  prev_ = {};
  prev_beat_ = {};
  prev_excluded_ = false;
  products_.clear();
  window_fill_ = 0;
  window_len_ = 0;
  sum_re_ = 0;
  sum_im_ = 0;
  fine_re_ = 0;
  fine_im_ = 0;
  window_clean_ = true;
  smooth_ = 0;
  rate_ = 0;
  held_ = 0;
  windows_ = 0;
  quiet_ = 0;
  win_prev_ = 0;
  win_prev_valid_ = false;
  variance_ = 0;
  freq_valid_ = false;
  variance_loop_ = 0;
  freq_valid_loop_ = false;
  closes_.clear();
  updates_.clear();
}

void Cfe::run_loop(const Close& close, const CfeCfg& cfg, bool track) {
  constexpr uint64_t mask40 = (uint64_t{1} << 40) - 1;
  // the length the window was summed over sets the rescale, the baseline and the gain offset
  const unsigned win_log2 = close.win_log2;
  const unsigned offset = win_log2 < 5 ? 5 - win_log2 : 0;
  const unsigned kf_reg = track ? cfg.kf_trk : cfg.kf_acq;
  const unsigned kr_reg = track ? cfg.kr_trk : cfg.kr_acq;
  const unsigned kf = std::min(kf_reg + offset, 31u);
  const unsigned kr = kr_reg == 31 ? 31u : std::min(kr_reg + 2 * offset, 30u);
  Update update{close.beat + LOOP_LATENCY, 0, variance_loop_, freq_valid_loop_};
  const unsigned baseline = 1u << (13 - win_log2);

  // r and h are added once per window, so a new window length rescales them and the
  // window counts to keep the rate per symbol and the baseline in symbols
  if (win_prev_valid_ && win_log2 > win_prev_) {
    const unsigned up = win_log2 - win_prev_;
    rate_ = wrap(rate_ * (int64_t{1} << up), 40);
    held_ = wrap(held_ * (int64_t{1} << up), 40);
    windows_ >>= up;
    quiet_ >>= up;
  } else if (win_prev_valid_ && win_log2 < win_prev_) {
    const unsigned down = win_prev_ - win_log2;
    rate_ = wrap(rnd(rate_, down), 40);
    held_ = wrap(rnd(held_, down), 40);
    windows_ <<= down;
    quiet_ <<= down;
  }
  win_prev_ = win_log2;
  win_prev_valid_ = true;

  if (close.clean) {
    const int64_t diff = close.estimate - smooth_;
    const int64_t magnitude = diff < 0 ? -diff : diff;
    const int64_t dev = std::min<int64_t>(magnitude >> 14, 65535);
    variance_loop_ = static_cast<uint16_t>(variance_loop_ + rnd(dev - variance_loop_, 4));
    smooth_ = smooth_ + rnd(close.estimate - smooth_, cfg.lpf_shift);
    if (close.loop_en) {
      if (kr != 31) rate_ = wrap(rate_ + rnd(smooth_, kr), 40);
      update.add = static_cast<uint64_t>(rnd(smooth_, kf) + rate_) & mask40;
      freq_valid_loop_ = true;

      // held rate, a mean of r in the tracking gear over a baseline of 65,536 symbols, which
      // waits for a quiet baseline after a window that was not clean
      if (!track) {
        windows_ = 0;
      } else if (quiet_ > 0) {
        --quiet_;
      } else {
        windows_ = std::min(windows_ + 1, baseline);
        unsigned shift = 0;
        while ((2u << shift) <= windows_) ++shift;
        held_ = wrap(held_ + rnd(wrap(rate_ - held_, 40), shift), 40);
      }
    }
  } else if (close.loop_en) {
    // F is held until the held rate is complete
    update.add = windows_ >= baseline ? static_cast<uint64_t>(held_) & mask40 : 0;
    quiet_ = baseline;
  }
  update.variance = variance_loop_;
  update.freq_valid = freq_valid_loop_;
  updates_.push_back(update);
}

Cfe::Out Cfe::step(const SymBeat& in, Mode mode, const CfeCfg& cfg, const CfeCtl& ctl, const Fade& fade,
                   bool exchange) {
  constexpr uint64_t mask40 = (uint64_t{1} << 40) - 1;
  const uint64_t n = beat_;
  const bool faded = in.side.fade || tag_in_fade(fade, in.side.tag);
  const bool excluded = faded || ctl.holdover;
  const bool qpsk = mode_qpsk(mode);
  const bool dual = mode_dp(mode);

  // loop updates of earlier windows, with this beat's gains and gear
  while (!closes_.empty() && closes_.front().beat + GAIN_DELAY == n) {
    run_loop(closes_.front(), cfg, ctl.track);
    closes_.pop_front();
  }

  // front step removal on a marked beat
  if (in.side.marker) {
    const int64_t product = static_cast<int64_t>(static_cast<int32_t>(ctl.front_step)) *
                            static_cast<int64_t>(cfg.front_scale & 0xfffffu);
    const uint64_t g = static_cast<uint64_t>(rnd(product, 11)) & 0xffffffffu;
    freq_ = (freq_ - (g << 8)) & mask40;
  }

  // scheduled loop update
  while (!updates_.empty() && updates_.front().beat == n) {
    freq_ = (freq_ + updates_.front().add) & mask40;
    variance_ = updates_.front().variance;
    freq_valid_ = updates_.front().freq_valid;
    updates_.pop_front();
  }

  // kept within the unambiguous range of the estimator, Rs/4 for BPSK and Rs/8 for QPSK, before
  // the tracking gear only, because in tracking a reduction would move the lock by a period
  if (!ctl.track) freq_ = static_cast<uint64_t>(wrap(wrap(static_cast<int64_t>(freq_), 40), qpsk ? 38 : 39)) & mask40;

  // derotation
  const uint32_t f = static_cast<uint32_t>(freq_ >> 8);
  Out out;
  out.beat = in;
  out.beat.side.fade = faded;
  out.exchange = exchange;
  // a slipped beat follows 8 dropped symbols, so the phase advances over them
  const uint32_t advance = in.side.slip ? 8u : 0u;
  out.phase.valid = true;
  out.phase.phase = static_cast<uint16_t>((uint64_t{static_cast<uint32_t>(theta_ + advance * f)} + 0x8000u) >> 16);
  out.phase.step = static_cast<uint16_t>((uint64_t{f} + 0x8000u) >> 16);
  for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
    const uint32_t phi = theta_ + (advance + k) * f;
    const unsigned p = static_cast<unsigned>((phi + (uint32_t{1} << 21)) >> 22);
    if (float_form_) {
      const double turns = std::ldexp(static_cast<double>(phi), -32);
      out.beat.x[k] = derotate_float(in.x[k], turns);
      out.beat.y[k] = derotate_float(in.y[k], turns);
      continue;
    }
    out.beat.x[k] = derotate(in.x[k], p);
    out.beat.y[k] = derotate(in.y[k], p);
  }
  theta_ += (advance + 8) * f;
  out.sts.freq = static_cast<int32_t>(f);
  out.sts.freq_valid = freq_valid_;
  out.sts.variance = variance_;

  // M-th power differentials at lags of one symbol and one beat, none paired across a slip,
  // an exchange of the streams or an excluded beat
  int64_t beat_re = 0;
  int64_t beat_im = 0;
  int64_t fine_re = 0;
  int64_t fine_im = 0;
  for (unsigned stream = 0; stream < (dual ? 2u : 1u); ++stream) {
    const std::array<Cplx, SYM_PER_BEAT>& z = stream == 0 ? out.beat.x : out.beat.y;
    if (in.side.slip || exchange || prev_excluded_) {
      prev_[stream] = MPower{};
      prev_beat_[stream] = {};
    }
    for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
      const MPower w = float_form_ ? mth_power_float(z[k], qpsk) : mth_power(z[k], qpsk);
      const MPower& p = prev_[stream];
      beat_re += rnd(w.re * p.re + w.im * p.im, 8);
      beat_im += rnd(w.im * p.re - w.re * p.im, 8);
      prev_[stream] = w;
      const MPower& v = prev_beat_[stream][k];
      fine_re += rnd(w.re * v.re + w.im * v.im, 8);
      fine_im += rnd(w.im * v.re - w.re * v.im, 8);
      prev_beat_[stream][k] = w;
    }
  }
  prev_excluded_ = excluded;
  last_sums_ = {beat_re, beat_im, fine_re, fine_im};
  products_.push_back({n, beat_re, beat_im, fine_re, fine_im, excluded, ctl.loop_en});

  // window sums, LENGTH_DELAY beats behind the input so a window takes its length then
  if (products_.size() > LENGTH_DELAY) {
    const Products products = products_.front();
    products_.pop_front();
    if (window_fill_ == 0) {
      const unsigned win_log2 = cfg.win_log2 < 2 ? 2u : (cfg.win_log2 > 10 ? 10u : cfg.win_log2);
      window_len_ = 1u << win_log2;
    }
    sum_re_ += products.coarse_re;
    sum_im_ += products.coarse_im;
    fine_re_ += products.fine_re;
    fine_im_ += products.fine_im;
    if (products.excluded) window_clean_ = false;

    // the coarse angle picks the period of the fine one while the fine sum keeps half its magnitude
    if (++window_fill_ == window_len_) {
      const int64_t coarse = float_form_ ? angle_float(sum_re_, sum_im_, 18) : cordic_angle(sum_re_, sum_im_, 18, 14);
      const int64_t fine = float_form_ ? angle_float(fine_re_, fine_im_, 18) : cordic_angle(fine_re_, fine_im_, 18, 14);
      const auto magnitude = [](int64_t re, int64_t im) {
        return static_cast<uint64_t>(re < 0 ? ~re : re) | static_cast<uint64_t>(im < 0 ? ~im : im);
      };
      const bool coherent = magnitude(fine_re_, fine_im_) >= magnitude(sum_re_, sum_im_) >> 1;
      const int64_t correction = coherent ? wrap(fine - 8 * coarse, 18) : 0;
      fine_windows_ += coherent;
      const int64_t combined = wrap(8 * coarse + correction, 21);
      const int64_t estimate = combined * (qpsk ? (int64_t{1} << 17) : (int64_t{1} << 18));
      unsigned summed_log2 = 0;
      while ((2u << summed_log2) <= window_len_) ++summed_log2;
      closes_.push_back({products.beat, estimate, window_clean_, products.loop_en, summed_log2});
      window_fill_ = 0;
      sum_re_ = 0;
      sum_im_ = 0;
      fine_re_ = 0;
      fine_im_ = 0;
      window_clean_ = true;
    }
  }

  ++beat_;
  return out;
}

}  // namespace nsy_model
