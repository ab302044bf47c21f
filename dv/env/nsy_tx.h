#pragma once

#include <complex>
#include <cstdint>
#include <set>
#include <vector>

namespace nsy_env {

enum class Mode : uint8_t { SpBpsk = 0, SpQpsk = 1, DpBpsk = 2, DpQpsk = 3 };

enum class SymClass : uint8_t { Preamble = 1, Pilot = 2, Payload = 3 };

constexpr uint64_t kPatternA = 0x9e1a6a80fd1238deULL;
constexpr uint64_t kPatternB = 0xb245ce6858454075ULL;
constexpr uint16_t kPrbsSeedX = 0x0001;
constexpr uint16_t kPrbsSeedY = 0x5555;
constexpr uint32_t kPreambleLen = 64;

inline bool is_dual(Mode mode) { return mode == Mode::DpBpsk || mode == Mode::DpQpsk; }
inline bool is_qpsk(Mode mode) { return mode == Mode::SpQpsk || mode == Mode::DpQpsk; }

// pilot sequence, x^15 + x^14 + 1 in Fibonacci form with stage i held in bit i-1
class Prbs15 {
 public:
  explicit Prbs15(uint16_t seed) : state_(seed & 0x7fff) {}
  int next() {
    int out = (state_ >> 14) & 1;
    int feedback = ((state_ >> 14) ^ (state_ >> 13)) & 1;
    state_ = static_cast<uint16_t>(((state_ << 1) | feedback) & 0x7fff);
    return out;
  }
  uint16_t state() const { return state_; }

 private:
  uint16_t state_;
};

// payload source, x^31 + x^28 + 1
class Prbs31 {
 public:
  explicit Prbs31(uint32_t seed) : state_(seed & 0x7fffffffu) {
    if (state_ == 0) state_ = 1;
  }
  int next() {
    int out = (state_ >> 30) & 1;
    int feedback = ((state_ >> 30) ^ (state_ >> 27)) & 1;
    state_ = ((state_ << 1) | feedback) & 0x7fffffffu;
    return out;
  }

 private:
  uint32_t state_;
};

struct TxConfig {
  Mode mode = Mode::SpQpsk;
  uint32_t frame_len = 4096;
  bool pilots_on = true;
  uint32_t pilot_spacing = 64;
  uint64_t pattern_a = kPatternA;
  uint64_t pattern_b = kPatternB;
  uint16_t prbs_seed_x = kPrbsSeedX;
  uint16_t prbs_seed_y = kPrbsSeedY;
  uint32_t payload_seed = 1;
  uint32_t first_frame = 0;
};

struct TxSymbol {
  std::complex<double> x;
  std::complex<double> y;
  SymClass cls;
  uint32_t frame;
  uint32_t pos;
  uint64_t index;
};

// class of symbol pos in a frame, shared by the transmitter and the testbenches
SymClass symbol_class(uint32_t pos, bool pilots_on, uint32_t pilot_spacing);

// payload symbols and bits per frame
uint32_t payload_symbols(uint32_t frame_len, bool pilots_on, uint32_t pilot_spacing);
uint32_t bits_per_symbol_time(Mode mode);

class Transmitter {
 public:
  explicit Transmitter(const TxConfig& cfg);

  TxSymbol next();

  const TxConfig& config() const { return cfg_; }

  // sends the known symbol at this index with the wrong sign, as a pilot lost to noise
  void invert(uint64_t index) { inverted_.insert(index); }
  uint64_t symbols_sent() const { return index_; }

  // payload bits of a frame in bit-stream order, kept from the first frame on
  const std::vector<uint8_t>& frame_bits(uint32_t frame) const;

  // codeword cutting of a frame's payload bits, leftovers at the frame end dropped
  uint32_t codewords_per_frame(uint32_t n_cw) const;
  uint32_t leftover_bits(uint32_t n_cw) const;
  std::vector<uint8_t> codeword_bits(uint32_t frame, uint32_t n_cw, uint32_t index) const;
  uint32_t frames_started() const { return static_cast<uint32_t>(bits_.size()); }

 private:
  std::complex<double> map_known(int bit) const;
  std::complex<double> map_payload(Prbs31& source, std::vector<uint8_t>& bits);

  TxConfig cfg_;
  Prbs31 payload_;
  Prbs15 pilot_x_;
  Prbs15 pilot_y_;
  uint32_t pos_ = 0;
  uint32_t frame_ = 0;
  uint64_t index_ = 0;
  std::vector<std::vector<uint8_t>> bits_;
  std::set<uint64_t> inverted_;
};

}  // namespace nsy_env
