#include "nsy_channel.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace nsy_env {

namespace {

uint64_t splitmix(uint64_t& x) {
  uint64_t z = (x += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

constexpr int kTableRes = 1024;

}  // namespace

Random::Random(uint64_t seed) {
  uint64_t x = seed;
  for (uint64_t& word : state_) word = splitmix(x);
}

uint64_t Random::next() {
  uint64_t result = rotl(state_[1] * 5, 7) * 9;
  uint64_t t = state_[1] << 17;
  state_[2] ^= state_[0];
  state_[3] ^= state_[1];
  state_[1] ^= state_[2];
  state_[0] ^= state_[3];
  state_[2] ^= t;
  state_[3] = rotl(state_[3], 45);
  return result;
}

double Random::uniform() { return (next() >> 11) * (1.0 / 9007199254740992.0); }

double Random::gaussian() {
  if (spare_valid_) {
    spare_valid_ = false;
    return spare_;
  }
  double u1 = 0.0;
  while (u1 <= 0.0) u1 = uniform();
  double u2 = uniform();
  double radius = std::sqrt(-2.0 * std::log(u1));
  spare_ = radius * std::sin(2.0 * M_PI * u2);
  spare_valid_ = true;
  return radius * std::cos(2.0 * M_PI * u2);
}

double rrc(double t, double rolloff) {
  const double b = rolloff;
  if (std::fabs(t) < 1e-12) return 1.0 - b + 4.0 * b / M_PI;
  if (b > 0.0 && std::fabs(std::fabs(t) - 1.0 / (4.0 * b)) < 1e-9) {
    return b / M_SQRT2 *
           ((1.0 + 2.0 / M_PI) * std::sin(M_PI / (4.0 * b)) +
            (1.0 - 2.0 / M_PI) * std::cos(M_PI / (4.0 * b)));
  }
  double num = std::sin(M_PI * t * (1.0 - b)) + 4.0 * b * t * std::cos(M_PI * t * (1.0 + b));
  double den = M_PI * t * (1.0 - (4.0 * b * t) * (4.0 * b * t));
  return num / den;
}

Channel::Channel(const ChannelConfig& cfg, Transmitter& tx)
    : cfg_(cfg), tx_(tx), noise_rng_(cfg.seed * 4 + 1), tx_phase_rng_(cfg.seed * 4 + 2),
      lo_phase_rng_(cfg.seed * 4 + 3) {
  if (cfg.symbol_rate <= 0.0 || cfg.span < 2 || cfg.span % 2 || cfg.y_delay < 0 || cfg.y_delay > 1)
    throw std::invalid_argument("channel");
  tx_rate_ = cfg.symbol_rate * (1.0 + cfg.clock_ppm * 1e-6);

  // pulse table over the span, linear interpolation between points
  table_step_ = 1.0 / kTableRes;
  int half = cfg.span / 2;
  table_.resize(static_cast<size_t>(cfg.span) * kTableRes + 2);
  for (size_t i = 0; i < table_.size(); ++i) {
    double t = -half + static_cast<double>(i) * table_step_;
    table_[i] = std::fabs(t) <= half ? rrc(t, cfg.rolloff) : 0.0;
  }

  // noise per complex sample for unit symbol energy per polarization
  double sps = kConverterRate / cfg.symbol_rate;
  noise_var_ = std::isinf(cfg.esn0_db) ? 0.0 : sps / std::pow(10.0, cfg.esn0_db / 10.0);

  // fixed converter gain from the expected power per lane
  double tx_power = is_dual(tx.config().mode) ? 2.0 : 1.0;
  double lane_power = (tx_power / 2.0 + noise_var_) / 2.0;
  gain_ = cfg.rms_lsb / std::sqrt(lane_power);

  // random Jones matrix and rotation axis
  Random pol_rng(cfg.seed * 4 + 4);
  if (cfg.set_pol) {
    pol_base_[0][0] = cfg.pol_matrix[0];
    pol_base_[0][1] = cfg.pol_matrix[1];
    pol_base_[1][0] = cfg.pol_matrix[2];
    pol_base_[1][1] = cfg.pol_matrix[3];
    pol_axis_[0] = 1.0;
    pol_axis_[1] = 0.0;
    pol_axis_[2] = 0.0;
  } else if (cfg.random_pol) {
    double q[4];
    double norm = 0.0;
    for (double& v : q) {
      v = pol_rng.gaussian();
      norm += v * v;
    }
    norm = std::sqrt(norm);
    std::complex<double> a(q[0] / norm, q[1] / norm);
    std::complex<double> b(q[2] / norm, q[3] / norm);
    pol_base_[0][0] = a;
    pol_base_[0][1] = -std::conj(b);
    pol_base_[1][0] = b;
    pol_base_[1][1] = std::conj(a);
    double axis_norm = 0.0;
    for (double& v : pol_axis_) {
      v = pol_rng.gaussian();
      axis_norm += v * v;
    }
    for (double& v : pol_axis_) v /= std::sqrt(axis_norm);
  } else {
    pol_base_[0][0] = 1.0;
    pol_base_[0][1] = 0.0;
    pol_base_[1][0] = 0.0;
    pol_base_[1][1] = 1.0;
    pol_axis_[0] = 1.0;
    pol_axis_[1] = 0.0;
    pol_axis_[2] = 0.0;
  }
}

double Channel::pulse(double t) const {
  double u = (t + cfg_.span / 2) * kTableRes;
  if (u < 0.0) return 0.0;
  size_t i = static_cast<size_t>(u);
  if (i + 1 >= table_.size()) return 0.0;
  double frac = u - static_cast<double>(i);
  return table_[i] + frac * (table_[i + 1] - table_[i]);
}

void Channel::fill_until(int64_t last) {
  while (window_base_ + static_cast<int64_t>(window_.size()) <= last) window_.push_back(tx_.next());
}

const TxSymbol* Channel::symbol(uint64_t index) const {
  int64_t offset = static_cast<int64_t>(index) - window_base_;
  if (offset < 0 || offset >= static_cast<int64_t>(window_.size())) return nullptr;
  return &window_[static_cast<size_t>(offset)];
}

void Channel::add_delay_step(const DelayStep& step) {
  // the window keeps one symbol before the pulse span, so the delay grows by one symbol at most
  if (step.symbols > 1) throw std::invalid_argument("delay step");
  auto at = cfg_.delay_steps.begin();
  while (at != cfg_.delay_steps.end() && at->start_s <= step.start_s) ++at;
  cfg_.delay_steps.insert(at, step);
}

int Channel::delay_symbols(double time) const {
  int delay = 0;
  for (const DelayStep& step : cfg_.delay_steps)
    if (time >= step.start_s) delay += step.symbols;
  return delay;
}

double Channel::symbol_time(double index) const {
  double delay = 0.0;
  for (const DelayStep& step : cfg_.delay_steps)
    if ((index - cfg_.start_symbol + delay) / tx_rate_ >= step.start_s) delay += step.symbols;
  return (index - cfg_.start_symbol + delay) / tx_rate_;
}

bool Channel::in_fade(double time) const {
  for (const Fade& fade : cfg_.fades)
    if (time >= fade.start_s && time < fade.start_s + fade.length_s) return true;
  return false;
}

void Channel::jones(double time, std::complex<double> m[2][2]) const {
  if (cfg_.pol_rate == 0.0) {
    for (int r = 0; r < 2; ++r)
      for (int c = 0; c < 2; ++c) m[r][c] = pol_base_[r][c];
    return;
  }
  // rotation exp(-j theta n.sigma) applied after the fixed matrix
  double theta = cfg_.pol_rate * time;
  double cs = std::cos(theta);
  double sn = std::sin(theta);
  const std::complex<double> j(0.0, 1.0);
  std::complex<double> rot[2][2];
  rot[0][0] = cs - j * sn * pol_axis_[0];
  rot[1][1] = cs + j * sn * pol_axis_[0];
  rot[0][1] = -j * sn * std::complex<double>(pol_axis_[1], -pol_axis_[2]);
  rot[1][0] = -j * sn * std::complex<double>(pol_axis_[1], pol_axis_[2]);
  for (int r = 0; r < 2; ++r)
    for (int c = 0; c < 2; ++c) m[r][c] = rot[r][0] * pol_base_[0][c] + rot[r][1] * pol_base_[1][c];
}

RxSample Channel::next_sample() {
  RxSample out{};
  double time = static_cast<double>(sample_) / kConverterRate;
  out.time = time;

  // pulse-shaped transmit field at the receiver sample time
  double u = time * tx_rate_ + cfg_.start_symbol - delay_symbols(time);
  int half = cfg_.span / 2;
  int64_t first = static_cast<int64_t>(std::ceil(u - half));
  int64_t last = static_cast<int64_t>(std::floor(u + half));
  first = std::max<int64_t>(first, 0);
  std::complex<double> field[2] = {0.0, 0.0};
  if (last >= 0) {
    fill_until(last);
    while (window_base_ < first - 1 && !window_.empty()) {
      window_.pop_front();
      ++window_base_;
    }
    for (int64_t k = first; k <= last; ++k) {
      const TxSymbol& sym = window_[static_cast<size_t>(k - window_base_)];
      double g = pulse(u - static_cast<double>(k));
      field[0] += g * sym.x;
      if (cfg_.y_delay == 0) field[1] += g * sym.y;
    }

    // the window keeps one symbol before first, which a delay of one needs
    for (int64_t k = std::max<int64_t>(first - cfg_.y_delay, window_base_); cfg_.y_delay && k <= last; ++k) {
      const TxSymbol& sym = window_[static_cast<size_t>(k - window_base_)];
      field[1] += pulse(u - static_cast<double>(k + cfg_.y_delay)) * sym.y;
    }
  }

  // fades act on the optical signal only
  for (const Fade& fade : cfg_.fades) {
    if (time >= fade.start_s && time < fade.start_s + fade.length_s) {
      double scale = std::pow(10.0, -fade.depth_db / 20.0);
      field[0] *= scale;
      field[1] *= scale;
    }
  }

  // transmit laser phase and polarization state
  std::complex<double> tx_rot = std::polar(1.0, tx_phase_);
  field[0] *= tx_rot;
  field[1] *= tx_rot;
  std::complex<double> m[2][2];
  jones(time, m);
  std::complex<double> rx[2] = {m[0][0] * field[0] + m[0][1] * field[1],
                                m[1][0] * field[0] + m[1][1] * field[1]};

  // carrier offset, Doppler ramp and local oscillator phase
  double carrier = 2.0 * M_PI * (cfg_.carrier_hz * time + 0.5 * cfg_.doppler_hz_per_s * time * time) +
                   cfg_.carrier_phase - lo_phase_;
  for (const PhaseJump& jump : cfg_.phase_jumps)
    if (time >= jump.start_s) carrier += jump.radians;
  for (const FreqBurst& burst : cfg_.freq_bursts)
    if (time >= burst.start_s)
      carrier += 2.0 * M_PI * burst.hz * (std::min(time, burst.start_s + burst.length_s) - burst.start_s);
  std::complex<double> beat_note = std::polar(1.0, carrier);
  for (int p = 0; p < 2; ++p) {
    out.clean[p] = rx[p] * beat_note;
    std::complex<double> noise(0.0, 0.0);
    if (noise_var_ > 0.0) {
      double sigma = std::sqrt(noise_var_ / 2.0);
      double re = noise_rng_.gaussian() * sigma;
      double im = noise_rng_.gaussian() * sigma;
      noise = {re, im};
    }
    out.noisy[p] = out.clean[p] + noise;
  }

  // 8-bit converters
  double rails[kLanes] = {out.noisy[0].real(), out.noisy[0].imag(), out.noisy[1].real(),
                          out.noisy[1].imag()};
  for (int lane = 0; lane < kLanes; ++lane) {
    double v = std::nearbyint(rails[lane] * gain_);
    out.code[lane] = static_cast<int8_t>(std::clamp(v, -128.0, 127.0));
  }

  // laser phase walks for the next sample
  double ts = 1.0 / kConverterRate;
  if (cfg_.tx_linewidth_hz > 0.0)
    tx_phase_ += std::sqrt(2.0 * M_PI * cfg_.tx_linewidth_hz * ts) * tx_phase_rng_.gaussian();
  if (cfg_.lo_linewidth_hz > 0.0)
    lo_phase_ += std::sqrt(2.0 * M_PI * cfg_.lo_linewidth_hz * ts) * lo_phase_rng_.gaussian();

  ++sample_;
  return out;
}

void Channel::next_beat(AdcBeat& beat, RxSample* samples) {
  for (int s = 0; s < kSamplesPerBeat; ++s) {
    RxSample sample = next_sample();
    for (int lane = 0; lane < kLanes; ++lane) beat.lane[lane][s] = sample.code[lane];
    if (samples) samples[s] = sample;
  }
}

void Channel::pack(const AdcBeat& beat, uint32_t words[kAdcWords]) {
  for (int w = 0; w < kAdcWords; ++w) words[w] = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    for (int s = 0; s < kSamplesPerBeat; ++s) {
      int bit = lane * 128 + s * 8;
      uint32_t byte = static_cast<uint8_t>(beat.lane[lane][s]);
      words[bit / 32] |= byte << (bit % 32);
    }
  }
}

}  // namespace nsy_env
