#include "nsy_model_pol.h"

#include <algorithm>
#include <cmath>

#include "nsy_model_math.h"

namespace nsy_model {

namespace {

const std::array<int32_t, 257>& sine_table() {
  static const std::array<int32_t, 257> table = [] {
    std::array<int32_t, 257> values{};
    const double pi = 3.14159265358979323846;
    for (unsigned index = 0; index <= 256; ++index) {
      values[index] =
          static_cast<int32_t>(std::lround(32767.0 * std::sin(2.0 * pi * index / 1024.0)));
    }
    return values;
  }();
  return table;
}

enum Sum { XX = 0, YY = 1, YX_RE = 2, YX_IM = 3 };

}  // namespace

constexpr std::array<int32_t, 16> Pol::ATAN;

int32_t Pol::sine(uint16_t phase) {
  const auto& table = sine_table();
  const unsigned p = static_cast<unsigned>(((uint32_t{phase} + 32) >> 6) & 1023);
  const unsigned index = p & 255;
  switch (p >> 8) {
    case 0:
      return table[index];
    case 1:
      return table[256 - index];
    case 2:
      return -table[index];
    default:
      return -table[256 - index];
  }
}

Pol::Weights Pol::weights(uint16_t theta, uint16_t phi) {
  Weights w;
  const uint16_t half = static_cast<uint16_t>((uint32_t{theta} + 1) >> 1);
  const int64_t s = sine(half);
  w.wx = cosine(half);
  w.wyr = static_cast<int32_t>(rnd(s * cosine(phi), 15));
  w.wyi = static_cast<int32_t>(rnd(-(s * sine(phi)), 15));
  w.alpha = static_cast<uint16_t>(rnd(int64_t{w.wx} * w.wx, 15));
  return w;
}

void Pol::cordic(int64_t x0, int64_t y0, uint32_t& angle, int64_t& magnitude) {
  int64_t x = x0;
  int64_t y = y0;
  uint32_t z = 0;
  if (x0 < 0) {
    x = -x0;
    y = -y0;
    z = 1u << 19;
  }
  for (unsigned i = 0; i < 16; ++i) {
    const int64_t dx = shr(y, i);
    const int64_t dy = shr(x, i);
    if (y >= 0) {
      x += dx;
      y -= dy;
      z += static_cast<uint32_t>(ATAN[i]);
    } else {
      x -= dx;
      y += dy;
      z -= static_cast<uint32_t>(ATAN[i]);
    }
    z &= (1u << 20) - 1;
  }
  angle = z;
  magnitude = x;
}

void Pol::reset() {
  beat_ = 0;
  inputs_.clear();
  beat_sums_.clear();
  applied_.clear();
  window_ = Window{};
  estimates_pending_.clear();
  filter_.fill(0);
  theta_ = 0;
  phi_ = 0;
  frozen_ = false;
  history_.clear();
  previous_active_ = false;
  load_pending_ = false;
  load_entry_ = false;
  lag_previous_ = Cplx{};
  lags_.clear();
  lag_sums_.fill(0);
  lag_faded_ = false;
  lag_results_.clear();
  status_ = PolSts{};
  status_.alpha = weights(0, 0).alpha;
}

bool Pol::step(const SmpBeat& in, Mode mode, const PolCfg& cfg, const PolCtl& ctl, const Fade& fade,
               SmpBeat& out) {
  const long k = beat_;
  const unsigned a = std::max<unsigned>(cfg.acc_log2, 5);
  const long window_length = 1L << a;

  inputs_.push_back(in);
  while (inputs_.size() > 5) inputs_.pop_front();

  // beat sums of the strided samples
  std::array<int64_t, 4> sums{};
  for (unsigned s = 0; s < SMP_PER_BEAT; s += 1u << cfg.acc_stride) {
    const int64_t xr = in.x[s].re;
    const int64_t xi = in.x[s].im;
    const int64_t yr = in.y[s].re;
    const int64_t yi = in.y[s].im;
    sums[XX] += xr * xr + xi * xi;
    sums[YY] += yr * yr + yi * yi;
    sums[YX_RE] += yr * xr + yi * xi;
    sums[YX_IM] += yi * xr - yr * xi;
  }
  beat_sums_.push_back(sums);
  while (beat_sums_.size() > 5) beat_sums_.pop_front();

  // restore load requested with the previous beat, ahead of any update or apply
  bool load_now = false;
  if (load_pending_) {
    load_pending_ = false;
    load_now = true;
    if (load_entry_) {
      filter_ = load_value_.filter;
      theta_ = load_value_.theta;
      phi_ = load_value_.phi;
      frozen_ = load_value_.frozen;
      ++restores_;
    }
    if (window_.started) window_.discarded = true;
    for (Estimate& estimate : estimates_pending_) {
      if (k <= estimate.last + APPLY_DELAY) estimate.discarded = true;
    }
  }

  // restore request on a rising fade.active, searched in the history before this beat's write
  if (fade.active && !previous_active_) {
    load_pending_ = true;
    load_entry_ = false;
    for (auto entry = history_.rbegin(); entry != history_.rend(); ++entry) {
      const uint16_t age = static_cast<uint16_t>(fade.onset - 1 - entry->tag);
      if (age < 0x8000) {
        load_entry_ = true;
        load_value_ = *entry;
        break;
      }
    }
  }
  previous_active_ = fade.active;

  // window sums, beat k-4
  if (k >= 4) {
    const long n = k - 4;
    const SmpBeat& source = inputs_[inputs_.size() - 5];
    const std::array<int64_t, 4>& beat = beat_sums_[beat_sums_.size() - 5];
    if (n % window_length == 0) {
      window_ = Window{};
      window_.started = true;
      window_.discarded = load_now;
    }
    if (tag_in_fade(fade, source.side.tag)) window_.masked = true;
    for (unsigned index = 0; index < 4; ++index) window_.sums[index] += beat[index];
    if (n % window_length == window_length - 1) {
      if (!window_.masked && !ctl.freeze && !window_.discarded) {
        Estimate estimate;
        estimate.last = n;
        estimate.tag = source.side.tag;
        estimate.sums = window_.sums;
        estimates_pending_.push_back(estimate);
      }
      window_ = Window{};
    }
  }

  // estimate steps at beats e+7 and e+30
  for (Estimate& estimate : estimates_pending_) {
    if (estimate.discarded) continue;

    // the window takes lpf_shift once, at its norm step, for the whole low-pass update
    if (k == estimate.last + NORM_DELAY) estimate.lpf_shift = cfg.lpf_shift;
    if (k == estimate.last + FILTER_DELAY) {
      for (unsigned index = 0; index < 4; ++index) {
        const int64_t mean = rnd(estimate.sums[index], a);
        filter_[index] += rnd(mean * 65536 - filter_[index], estimate.lpf_shift);
      }
      uint32_t angle = 0;
      int64_t magnitude = 0;
      cordic(rnd(filter_[YX_RE], 16), rnd(filter_[YX_IM], 16), angle, magnitude);
      estimate.phi = static_cast<uint16_t>(rnd(angle, 4));
      const int64_t cross = rnd(magnitude * CORDIC_GAIN_INVERSE, 15);
      const int64_t difference = rnd(filter_[XX], 16) - rnd(filter_[YY], 16);
      cordic(difference, 2 * cross, angle, magnitude);
      estimate.theta = static_cast<uint16_t>(rnd(angle, 4));
      const uint16_t half = static_cast<uint16_t>((uint32_t{estimate.theta} + 1) >> 1);
      const int64_t c = cosine(half);
      const int64_t s = sine(half);
      const int64_t alpha = rnd(c * c, 15);
      const int64_t beta = rnd(s * s, 15);
      estimate.frozen = std::min(alpha, beta) < cfg.alpha_min;
      last_weaker_ = static_cast<uint16_t>(std::min(alpha, beta));
    }
    if (k == estimate.last + APPLY_DELAY) {
      theta_ = estimate.theta;
      if (!estimate.frozen) phi_ = estimate.phi;
      frozen_ = estimate.frozen;
      ++estimates_;
      if (estimate.frozen) ++frozen_estimates_;
      Entry entry;
      entry.filter = filter_;
      entry.theta = theta_;
      entry.phi = phi_;
      entry.frozen = frozen_;
      entry.tag = estimate.tag;
      history_.push_back(entry);
      while (history_.size() > HISTORY) history_.pop_front();
    }
  }
  while (!estimates_pending_.empty() && estimates_pending_.front().last + APPLY_DELAY <= k) {
    estimates_pending_.pop_front();
  }

  // combiner on beat k-2 with the angles applied up to beat k-4
  bool emitted = false;
  if (k >= 2) {
    const SmpBeat& source = inputs_[inputs_.size() - 3];
    std::pair<uint16_t, uint16_t> angles{0, 0};
    if (k >= 4) angles = applied_[applied_.size() - 4];
    const Weights w = weights(angles.first, angles.second);
    out = SmpBeat{};
    out.side = source.side;
    out.side.fade = tag_in_fade(fade, source.side.tag);
    for (unsigned s = 0; s < SMP_PER_BEAT; ++s) {
      const Cplx& x = source.x[s];
      const Cplx& y = source.y[s];
      if (mode_dp(mode)) {
        out.x[s] = x;
        out.y[s] = y;
      } else {
        const int64_t re = int64_t{w.wx} * x.re + int64_t{w.wyr} * y.re - int64_t{w.wyi} * y.im;
        const int64_t im = int64_t{w.wx} * x.im + int64_t{w.wyr} * y.im + int64_t{w.wyi} * y.re;
        out.x[s].re = static_cast<int16_t>(sat(rnd(re, 15), SMP_W));
        out.x[s].im = static_cast<int16_t>(sat(rnd(im, 15), SMP_W));
      }
    }
    emitted = true;

    // lag-one term of this output beat, summed four beats later
    Lag lag;
    lag.beat = k - 2;
    lag.faded = out.side.fade;
    for (unsigned s = 0; s < SMP_PER_BEAT; ++s) {
      const Cplx& now = out.x[s];
      const Cplx& before = s == 0 ? lag_previous_ : out.x[s - 1];
      lag.re += int64_t{now.re} * before.re + int64_t{now.im} * before.im;
      lag.im += int64_t{now.im} * before.re - int64_t{now.re} * before.im;
    }
    lag_previous_ = out.x[SMP_PER_BEAT - 1];
    lags_.push_back(lag);
  }

  // lag window sums, output beat k-6
  if (!lags_.empty() && lags_.front().beat == k - 6) {
    const Lag lag = lags_.front();
    lags_.pop_front();
    if (lag.beat % window_length == 0) {
      lag_sums_.fill(0);
      lag_faded_ = false;
    }
    lag_sums_[0] += lag.re;
    lag_sums_[1] += lag.im;
    lag_faded_ = lag_faded_ || lag.faded;
    if (lag.beat % window_length == window_length - 1 && !lag_faded_) {
      Lag result;
      result.beat = lag.beat + 7;
      result.re = sat(rnd(lag_sums_[0], a), 32);
      result.im = sat(rnd(lag_sums_[1], a), 32);
      lag_results_.push_back(result);
    }
  }
  status_.lag_valid = false;
  if (!lag_results_.empty() && lag_results_.front().beat == k) {
    status_.lag_valid = true;
    status_.lag_re = static_cast<int32_t>(lag_results_.front().re);
    status_.lag_im = static_cast<int32_t>(lag_results_.front().im);
    lag_results_.pop_front();
  }

  // applied angles after this beat, weights in force follow two beats later
  applied_.push_back({theta_, phi_});
  while (applied_.size() > 6) applied_.pop_front();
  std::pair<uint16_t, uint16_t> in_force{0, 0};
  if (applied_.size() >= 3 && k >= 2) in_force = applied_[applied_.size() - 3];
  status_.alpha = weights(in_force.first, in_force.second).alpha;
  status_.phi = phi_;
  status_.phi_frozen = frozen_;

  ++beat_;
  return emitted;
}

}  // namespace nsy_model
