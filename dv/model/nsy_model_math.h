#pragma once

#include <cmath>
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

// vectoring CORDIC on a normalized sum, angle of angle_bits with 2^angle_bits a turn
inline int64_t cordic_angle(int64_t sum_re, int64_t sum_im, unsigned angle_bits, unsigned iterations) {
  // normalize to 16 bits by the larger one's-complement magnitude
  const uint64_t ca = static_cast<uint64_t>(sum_re >= 0 ? sum_re : -sum_re - 1);
  const uint64_t ci = static_cast<uint64_t>(sum_im >= 0 ? sum_im : -sum_im - 1);
  const uint64_t larger = ca > ci ? ca : ci;
  unsigned length = 0;
  while (length < 64 && (larger >> length) != 0) ++length;
  const unsigned shift = length > 15 ? length - 15 : 0;
  const int64_t x0 = sum_re >> shift;
  const int64_t y0 = sum_im >> shift;
  if (x0 == 0 && y0 == 0) return 0;

  int64_t x = x0;
  int64_t y = y0;
  int64_t z = 0;
  if (x0 < 0) {
    x = -x0;
    y = -y0;
    z = int64_t{1} << (angle_bits - 1);
  }
  for (unsigned i = 0; i < iterations; ++i) {
    const int64_t step =
        static_cast<int64_t>(std::floor(std::ldexp(std::atan(std::ldexp(1.0, -static_cast<int>(i))) / (2.0 * M_PI),
                                                   static_cast<int>(angle_bits)) +
                                        0.5));
    const int64_t xs = x >> i;
    const int64_t ys = y >> i;
    if (y >= 0) {
      x += ys;
      y -= xs;
      z += step;
    } else {
      x -= ys;
      y += xs;
      z -= step;
    }
  }
  return wrap(z, angle_bits);
}

}  // namespace nsy_model
