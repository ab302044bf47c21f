#pragma once

#include <cstdint>

namespace nsy_model {

// floor shift, well defined for negative values
inline int64_t shr(int64_t value, unsigned shift) {
  if (shift == 0) return value;
  if (value >= 0) return value >> shift;
  return -((-value - 1) >> shift) - 1;
}

// round half up: add 2^(k-1), then shift
inline int64_t rnd(int64_t value, unsigned shift) {
  if (shift == 0) return value;
  return shr(value + (int64_t{1} << (shift - 1)), shift);
}

inline int64_t sat(int64_t value, unsigned width) {
  const int64_t limit = (int64_t{1} << (width - 1)) - 1;
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return value;
}

// two's complement wrap to width bits
inline int64_t wrap(int64_t value, unsigned width) {
  const uint64_t mask = width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  const uint64_t bits = static_cast<uint64_t>(value) & mask;
  const uint64_t sign = uint64_t{1} << (width - 1);
  return static_cast<int64_t>(bits ^ sign) - static_cast<int64_t>(sign);
}

inline uint64_t mask_bits(uint64_t value, unsigned width) {
  return width >= 64 ? value : value & ((uint64_t{1} << width) - 1);
}

}  // namespace nsy_model
