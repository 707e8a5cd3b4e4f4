// FP32 and FP16 arithmetic of the block
#include "dm_fp32.h"

#include <cstring>

namespace dm {
namespace fp {

float to_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

uint32_t from_float(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

// A double result rounded once to float is correctly rounded for one add or multiply of two
// floats, because double carries more than twice the float precision plus two bits.
static uint32_t round_result(double exact) {
  const uint32_t bits = from_float(static_cast<float>(exact));
  if (is_nan(bits)) return kQuietNan;
  if (is_subnormal(bits)) return bits & kSign;
  return bits;
}

uint32_t add(uint32_t a, uint32_t b) {
  a = flush(a);
  b = flush(b);
  if (is_nan(a) || is_nan(b)) return kQuietNan;
  const double sum = double(to_float(a)) + double(to_float(b));
  return round_result(sum);
}

uint32_t mul(uint32_t a, uint32_t b) {
  a = flush(a);
  b = flush(b);
  if (is_nan(a) || is_nan(b)) return kQuietNan;
  const double product = double(to_float(a)) * double(to_float(b));
  return round_result(product);
}

// Correctly rounded 1/a from the integer significand
uint32_t recip(uint32_t a) {
  a = flush(a);
  const uint32_t sign = a & kSign;
  if (is_nan(a)) return kQuietNan;
  if (is_inf(a)) return sign;
  if (is_zero_or_subnormal(a)) return sign | 0x7F800000u;

  // a = m * 2^(e - 23) with m in [2^23, 2^24), so 1/a = (2^63 / m) * 2^(-e - 40)
  const int e = int((a >> 23) & 0xFF) - 127;
  const uint64_t m = (a & 0x7FFFFFu) | 0x800000u;
  const unsigned __int128 numerator = static_cast<unsigned __int128>(1) << 63;
  const uint64_t quotient = uint64_t(numerator / m);
  const bool inexact = (numerator % m) != 0;

  // quotient lies in (2^39, 2^40]; keep 24 significant bits
  int msb = 63;
  while (((quotient >> msb) & 1) == 0) msb--;
  const int shift = msb - 23;
  uint64_t significand = quotient >> shift;
  const uint64_t rest = quotient & ((uint64_t(1) << shift) - 1);
  const uint64_t half = uint64_t(1) << (shift - 1);
  if (rest > half || (rest == half && (inexact || (significand & 1)))) significand++;
  int exponent = msb - e - 40;
  if (significand == (uint64_t(1) << 24)) {
    significand >>= 1;
    exponent++;
  }

  // Below 2^-126 the IEEE result is subnormal and is flushed. The next input above 2^126 already
  // has a reciprocal below 2^-126 - 2^-150, so no result rounds up to 2^-126 from below.
  if (exponent < -126) return sign;
  return sign | (uint32_t(exponent + 127) << 23) | uint32_t(significand & 0x7FFFFFu);
}

uint32_t ldexp(uint32_t v, int n) {
  if (is_nan(v) || is_inf(v)) return v;
  if (is_zero_or_subnormal(v)) return v & kSign;
  const int exponent = int((v >> 23) & 0xFF) + n;
  if (exponent >= 255) return (v & kSign) | 0x7F800000u;
  if (exponent <= 0) return v & kSign;
  return (v & ~0x7F800000u) | (uint32_t(exponent) << 23);
}

bool less(uint32_t a, uint32_t b) { return to_float(flush(a)) < to_float(flush(b)); }
bool greater(uint32_t a, uint32_t b) { return to_float(flush(a)) > to_float(flush(b)); }

uint32_t from_int(__int128 value) {
  if (value == 0) return 0;
  const uint32_t sign = value < 0 ? kSign : 0;
  unsigned __int128 magnitude =
      value < 0 ? static_cast<unsigned __int128>(-value) : static_cast<unsigned __int128>(value);
  int msb = 127;
  while (((magnitude >> msb) & 1) == 0) msb--;
  int exponent = msb;
  uint64_t significand;
  if (msb <= 23) {
    significand = uint64_t(magnitude) << (23 - msb);
  } else {
    const int shift = msb - 23;
    significand = uint64_t(magnitude >> shift);
    const unsigned __int128 rest = magnitude & ((static_cast<unsigned __int128>(1) << shift) - 1);
    const unsigned __int128 half = static_cast<unsigned __int128>(1) << (shift - 1);
    if (rest > half || (rest == half && (significand & 1))) significand++;
    if (significand == (uint64_t(1) << 24)) {
      significand >>= 1;
      exponent++;
    }
  }
  if (exponent > 127) return sign | 0x7F800000u;
  return sign | (uint32_t(exponent + 127) << 23) | uint32_t(significand & 0x7FFFFFu);
}

float half_to_float(uint16_t h) {
  const uint32_t sign = uint32_t(h & 0x8000) << 16;
  const int exponent = (h >> 10) & 0x1F;
  uint32_t mantissa = h & 0x3FF;
  if (exponent == 0x1F) return to_float(sign | 0x7F800000u | (mantissa << 13));
  if (exponent == 0) {
    if (mantissa == 0) return to_float(sign);
    // Subnormal half: normalize into an FP32 normal
    int e = -14;
    while ((mantissa & 0x400) == 0) {
      mantissa <<= 1;
      e--;
    }
    mantissa &= 0x3FF;
    return to_float(sign | (uint32_t(e + 127) << 23) | (mantissa << 13));
  }
  return to_float(sign | (uint32_t(exponent - 15 + 127) << 23) | (mantissa << 13));
}

uint16_t float_to_half(float value) {
  const uint32_t bits = from_float(value);
  const uint16_t sign = uint16_t((bits >> 16) & 0x8000);
  const int biased = int((bits >> 23) & 0xFF);
  const uint32_t mantissa = bits & 0x7FFFFFu;
  if (biased == 0xFF) return mantissa ? 0x7E00 : uint16_t(sign | 0x7C00);
  if (biased == 0) return sign;  // FP32 zero or subnormal, far below the smallest half

  const int e = biased - 127;
  const uint32_t m = mantissa | 0x800000u;
  if (e > 15) return uint16_t(sign | 0x7C00);
  if (e >= -14) {
    uint32_t h = (uint32_t(e + 15) << 10) | ((m >> 13) & 0x3FF);
    const uint32_t rest = m & 0x1FFF;
    if (rest > 0x1000 || (rest == 0x1000 && (h & 1))) h++;  // a carry may reach infinity
    return uint16_t(sign | h);
  }
  // Subnormal half: units of 2^-24
  const int shift = 13 + (-14 - e);
  if (shift >= 32) return sign;
  const uint32_t q = m >> shift;
  const uint32_t rest = m & ((uint32_t(1) << shift) - 1);
  const uint32_t half = uint32_t(1) << (shift - 1);
  uint32_t h = q;
  if (rest > half || (rest == half && (q & 1))) h++;
  return uint16_t(sign | h);
}

}  // namespace fp
}  // namespace dm
