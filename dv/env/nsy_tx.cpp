#include "nsy_tx.h"

#include <cmath>
#include <stdexcept>

namespace nsy_env {

SymClass symbol_class(uint32_t pos, bool pilots_on, uint32_t pilot_spacing) {
  if (pos < kPreambleLen) return SymClass::Preamble;
  if (pilots_on && (pos - kPreambleLen) % pilot_spacing == 0) return SymClass::Pilot;
  return SymClass::Payload;
}

uint32_t payload_symbols(uint32_t frame_len, bool pilots_on, uint32_t pilot_spacing) {
  uint32_t count = frame_len - kPreambleLen;
  if (pilots_on) count -= (frame_len - kPreambleLen + pilot_spacing - 1) / pilot_spacing;
  return count;
}

uint32_t bits_per_symbol_time(Mode mode) {
  return (is_qpsk(mode) ? 2u : 1u) * (is_dual(mode) ? 2u : 1u);
}

Transmitter::Transmitter(const TxConfig& cfg)
    : cfg_(cfg), payload_(cfg.payload_seed), pilot_x_(cfg.prbs_seed_x), pilot_y_(cfg.prbs_seed_y),
      frame_(cfg.first_frame) {
  if (cfg.frame_len < 1024 || cfg.frame_len > 262144) throw std::invalid_argument("frame_len");
  if (cfg.pilots_on && (cfg.pilot_spacing < 16 || cfg.pilot_spacing > 4096))
    throw std::invalid_argument("pilot_spacing");
}

const std::vector<uint8_t>& Transmitter::frame_bits(uint32_t frame) const {
  return bits_.at(frame - cfg_.first_frame);
}

uint32_t Transmitter::codewords_per_frame(uint32_t n_cw) const {
  return payload_symbols(cfg_.frame_len, cfg_.pilots_on, cfg_.pilot_spacing) * bits_per_symbol_time(cfg_.mode) / n_cw;
}

uint32_t Transmitter::leftover_bits(uint32_t n_cw) const {
  return payload_symbols(cfg_.frame_len, cfg_.pilots_on, cfg_.pilot_spacing) * bits_per_symbol_time(cfg_.mode) % n_cw;
}

std::vector<uint8_t> Transmitter::codeword_bits(uint32_t frame, uint32_t n_cw, uint32_t index) const {
  const std::vector<uint8_t>& bits = frame_bits(frame);
  const size_t first = static_cast<size_t>(index) * n_cw;
  if (index >= codewords_per_frame(n_cw) || first + n_cw > bits.size()) throw std::out_of_range("codeword");
  return std::vector<uint8_t>(bits.begin() + static_cast<std::ptrdiff_t>(first),
                              bits.begin() + static_cast<std::ptrdiff_t>(first + n_cw));
}

std::complex<double> Transmitter::map_known(int bit) const {
  double sign = bit ? -1.0 : 1.0;
  if (is_qpsk(cfg_.mode)) return std::complex<double>(sign, sign) * M_SQRT1_2;
  return {sign, 0.0};
}

std::complex<double> Transmitter::map_payload(Prbs31& source, std::vector<uint8_t>& bits) {
  int bit_i = source.next();
  bits.push_back(static_cast<uint8_t>(bit_i));
  if (!is_qpsk(cfg_.mode)) return {bit_i ? -1.0 : 1.0, 0.0};
  int bit_q = source.next();
  bits.push_back(static_cast<uint8_t>(bit_q));
  return std::complex<double>(bit_i ? -1.0 : 1.0, bit_q ? -1.0 : 1.0) * M_SQRT1_2;
}

TxSymbol Transmitter::next() {
  if (pos_ == 0) {
    bits_.emplace_back();
    bits_.back().reserve(payload_symbols(cfg_.frame_len, cfg_.pilots_on, cfg_.pilot_spacing) *
                         bits_per_symbol_time(cfg_.mode));
    pilot_x_ = Prbs15(cfg_.prbs_seed_x);
    pilot_y_ = Prbs15(cfg_.prbs_seed_y);
  }

  TxSymbol sym{};
  sym.cls = symbol_class(pos_, cfg_.pilots_on, cfg_.pilot_spacing);
  sym.frame = frame_;
  sym.pos = pos_;
  sym.index = index_;
  bool dual = is_dual(cfg_.mode);

  switch (sym.cls) {
    case SymClass::Preamble:
      sym.x = map_known(static_cast<int>((cfg_.pattern_a >> pos_) & 1));
      if (dual) sym.y = map_known(static_cast<int>((cfg_.pattern_b >> pos_) & 1));
      break;
    case SymClass::Pilot: {
      int bit_x = pilot_x_.next();
      int bit_y = pilot_y_.next();
      sym.x = map_known(bit_x);
      if (dual) sym.y = map_known(bit_y);
      break;
    }
    case SymClass::Payload: {
      std::vector<uint8_t>& bits = bits_.back();
      sym.x = map_payload(payload_, bits);
      if (dual) sym.y = map_payload(payload_, bits);
      break;
    }
  }

  if (sym.cls != SymClass::Payload && inverted_.count(index_)) {
    sym.x = -sym.x;
    sym.y = -sym.y;
  }

  ++index_;
  if (++pos_ == cfg_.frame_len) {
    pos_ = 0;
    ++frame_;
  }
  return sym;
}

}  // namespace nsy_env
