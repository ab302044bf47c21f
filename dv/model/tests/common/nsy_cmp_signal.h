#pragma once

#include <cmath>
#include <complex>
#include <cstdint>
#include <deque>
#include <vector>

#include "nsy_cmp_util.h"
#include "nsy_model_math.h"

namespace nsy_cmp {

using Complex = std::complex<double>;

// raised-cosine pulse, t in symbols
inline double raised_cosine(double t, double rolloff) {
  const double pi = 3.14159265358979323846;
  const double sinc = std::fabs(t) < 1e-9 ? 1.0 : std::sin(pi * t) / (pi * t);
  const double edge = 2.0 * rolloff * t;
  if (std::fabs(std::fabs(edge) - 1.0) < 1e-9) return sinc * pi / 4.0;
  return sinc * std::cos(pi * rolloff * t) / (1.0 - edge * edge);
}

struct WaveConfig {
  double samples_per_symbol = 2.0;
  bool qpsk = true;
  bool dual = true;
  double rolloff = 0.3;
  int span = 10;
  double amplitude = 160.0;
  double noise = 0.0;
  double carrier = 0.0;
  double pol_angle = 0.0;
  double pol_phase = 0.0;
  double ellipticity = 0.0;
  std::vector<Complex> isi{1.0};
};

// pulse-shaped symbol stream for X and Y, one sample per call
class Waveform {
 public:
  Waveform(const WaveConfig& config, uint64_t seed) : config_(config), random_(seed) {
    const double c = std::cos(config.pol_angle);
    const double s = std::sin(config.pol_angle);
    const Complex e(std::cos(config.pol_phase), std::sin(config.pol_phase));
    const Complex r(std::cos(config.ellipticity), std::sin(config.ellipticity));
    jones_[0][0] = c * r;
    jones_[0][1] = -s * std::conj(e);
    jones_[1][0] = s * e;
    jones_[1][1] = c * std::conj(r);
  }

  void next(Complex& x, Complex& y) {
    const double sps = config_.samples_per_symbol;
    const double centre = time_ / sps;
    const int64_t first = static_cast<int64_t>(std::floor(centre)) - config_.span;
    const int64_t last = static_cast<int64_t>(std::floor(centre)) + config_.span + 1;
    while (base_ + static_cast<int64_t>(symbols_.size()) <= last) symbols_.push_back(draw());
    while (base_ < first - 2) {
      symbols_.pop_front();
      ++base_;
    }
    Complex sx = 0.0;
    Complex sy = 0.0;
    for (int64_t m = std::max<int64_t>(first, base_); m <= last; ++m) {
      const double pulse = raised_cosine(centre - static_cast<double>(m), config_.rolloff);
      sx += pulse * symbols_[m - base_].first;
      sy += pulse * symbols_[m - base_].second;
    }
    const Complex mx = jones_[0][0] * sx + jones_[0][1] * sy;
    const Complex my = jones_[1][0] * sx + jones_[1][1] * sy;
    history_.push_front({mx, my});
    if (history_.size() > config_.isi.size()) history_.pop_back();
    x = 0.0;
    y = 0.0;
    for (std::size_t tap = 0; tap < history_.size(); ++tap) {
      x += config_.isi[tap] * history_[tap].first;
      y += config_.isi[tap] * history_[tap].second;
    }
    const Complex rotation = std::polar(1.0, 2.0 * 3.14159265358979323846 * phase_);
    x *= rotation * config_.amplitude;
    y *= rotation * config_.amplitude;
    if (config_.noise > 0.0) {
      x += Complex(random_.normal(), random_.normal()) * config_.noise;
      y += Complex(random_.normal(), random_.normal()) * config_.noise;
    }
    phase_ += config_.carrier;
    phase_ -= std::floor(phase_);
    time_ += 1.0;
  }

 private:
  std::pair<Complex, Complex> draw() {
    auto bit = [this]() { return random_.bits(1) ? -1.0 : 1.0; };
    Complex x;
    Complex y;
    if (config_.qpsk) {
      x = Complex(bit(), bit()) / std::sqrt(2.0);
      y = Complex(bit(), bit()) / std::sqrt(2.0);
    } else {
      x = Complex(bit(), 0.0);
      y = Complex(bit(), 0.0);
    }
    if (!config_.dual) y = 0.0;
    return {x, y};
  }

  WaveConfig config_;
  Random random_;
  Complex jones_[2][2];
  std::deque<std::pair<Complex, Complex>> symbols_;
  std::deque<std::pair<Complex, Complex>> history_;
  int64_t base_ = 0;
  double time_ = 0.0;
  double phase_ = 0.0;
};

inline int16_t quantize(double value, unsigned width) {
  return static_cast<int16_t>(nsy_model::sat(static_cast<int64_t>(std::lround(value)), width));
}

// valid cycles at a given density, the rest are gaps
class Gaps {
 public:
  Gaps(uint64_t seed, double density) : random_(seed), density_(density) {}
  bool next() { return density_ >= 1.0 || random_.uniform() < density_; }

 private:
  Random random_;
  double density_;
};

}  // namespace nsy_cmp
