#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <limits>
#include <vector>

#include "nsy_tx.h"

namespace nsy_env {

constexpr double kConverterRate = 7.2e9;
constexpr double kClockRate = 450e6;
constexpr int kLanes = 4;
constexpr int kSamplesPerBeat = 16;
constexpr int kAdcWords = kLanes * kSamplesPerBeat * 8 / 32;

// xoshiro256** with Box-Muller, so runs repeat on any library
class Random {
 public:
  explicit Random(uint64_t seed);
  uint64_t next();
  double uniform();
  double gaussian();

 private:
  uint64_t state_[4];
  bool spare_valid_ = false;
  double spare_ = 0.0;
};

// signal attenuation over a time window, noise unchanged
struct Fade {
  double start_s;
  double length_s;
  double depth_db;
};

// carrier phase step at a time, kept from then on
struct PhaseJump {
  double start_s;
  double radians;
};

// carrier frequency offset added over a time window, the phase continuous at both ends
struct FreqBurst {
  double start_s;
  double length_s;
  double hz;
};

// path delay changed by a whole number of symbols at a time, kept from then on
struct DelayStep {
  double start_s;
  int symbols;
};

struct ChannelConfig {
  double symbol_rate = 2.5e9;
  // transmit symbol clock against nominal, and the transmit symbol index at the first sample
  double clock_ppm = 0.0;
  double start_symbol = 0.0;
  double rolloff = 0.25;
  // pulse truncated to this many symbols, centred
  int span = 32;
  // Y sent this many symbols after X, 0 or 1
  int y_delay = 0;
  double carrier_hz = 0.0;
  double doppler_hz_per_s = 0.0;
  double carrier_phase = 0.0;  // rad
  double tx_linewidth_hz = 0.0;
  double lo_linewidth_hz = 0.0;
  bool random_pol = false;
  // fixed Jones matrix instead of the identity or a random one
  bool set_pol = false;
  std::array<std::complex<double>, 4> pol_matrix{1.0, 0.0, 0.0, 1.0};
  double pol_rate = 0.0;  // rad/s about a random Stokes axis
  // per polarization, infinite for no noise
  double esn0_db = std::numeric_limits<double>::infinity();
  std::vector<Fade> fades;
  std::vector<PhaseJump> phase_jumps;
  std::vector<FreqBurst> freq_bursts;
  std::vector<DelayStep> delay_steps;
  // converter RMS in LSB, averaged over the four lanes
  double rms_lsb = 32.0;
  uint64_t seed = 1;
};

struct RxSample {
  std::array<std::complex<double>, 2> clean;
  std::array<std::complex<double>, 2> noisy;
  std::array<int8_t, kLanes> code;
  double time;
};

struct AdcBeat {
  int8_t lane[kLanes][kSamplesPerBeat];
};

// root-raised-cosine pulse of unit energy per symbol, t in symbols
double rrc(double t, double rolloff);

class Channel {
 public:
  Channel(const ChannelConfig& cfg, Transmitter& tx);

  RxSample next_sample();
  void next_beat(AdcBeat& beat, RxSample* samples = nullptr);

  // lane L sample s at bits [L*128 + s*8 +: 8] of 16 little-endian words
  static void pack(const AdcBeat& beat, uint32_t words[kAdcWords]);

  double samples_per_symbol() const { return kConverterRate / tx_rate_; }
  double gain() const { return gain_; }
  double noise_variance() const { return noise_var_; }
  uint64_t samples() const { return sample_; }
  const TxSymbol* symbol(uint64_t index) const;
  bool in_fade(double time) const;

  // events added while running, in channel time
  void add_fade(const Fade& fade) { cfg_.fades.push_back(fade); }
  void add_phase_jump(const PhaseJump& jump) { cfg_.phase_jumps.push_back(jump); }
  void add_freq_burst(const FreqBurst& burst) { cfg_.freq_bursts.push_back(burst); }
  void add_delay_step(const DelayStep& step);
  double time() const { return static_cast<double>(sample_) / kConverterRate; }
  double symbol_rate() const { return tx_rate_; }

  // receive time of the centre of transmitted symbol index. A symbol that a delay step
  // repeats takes its first time, and one that a step skips lies within a symbol before it.
  double symbol_time(double index) const;

 private:
  double pulse(double t) const;
  void fill_until(int64_t last);
  void jones(double time, std::complex<double> m[2][2]) const;
  int delay_symbols(double time) const;

  ChannelConfig cfg_;
  Transmitter& tx_;
  double tx_rate_;
  double noise_var_;
  double gain_;
  double table_step_;
  std::vector<double> table_;
  std::deque<TxSymbol> window_;
  int64_t window_base_ = 0;
  uint64_t sample_ = 0;
  Random noise_rng_;
  Random tx_phase_rng_;
  Random lo_phase_rng_;
  double tx_phase_ = 0.0;
  double lo_phase_ = 0.0;
  std::complex<double> pol_base_[2][2];
  double pol_axis_[3];
};

}  // namespace nsy_env
