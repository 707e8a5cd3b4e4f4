// Reference FP32 arithmetic for the FP32 unit test: host float arithmetic with
// subnormal inputs read as zero, subnormal results flushed to zero and every
// NaN made the canonical quiet NaN. The reciprocal is exact integer arithmetic.

#include <cstdint>
#include <cstring>

namespace {

constexpr uint32_t kSign = 0x80000000u;
constexpr uint32_t kExpMask = 0x7F800000u;
constexpr uint32_t kManMask = 0x007FFFFFu;
constexpr uint32_t kQuietNan = 0x7FC00000u;

float to_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

uint32_t to_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

bool is_nan(uint32_t bits) { return (bits & kExpMask) == kExpMask && (bits & kManMask) != 0; }

// Subnormal to signed zero
uint32_t flush(uint32_t bits) { return (bits & kExpMask) == 0 ? bits & kSign : bits; }

uint32_t finish(float value) {
  uint32_t bits = to_bits(value);
  return is_nan(bits) ? kQuietNan : flush(bits);
}

int top_bit(uint64_t value) { return 63 - __builtin_clzll(value); }

// Rounds (sig + fraction) * 2^exp2 to FP32 with gradual underflow, round to
// nearest even; inexact says the fraction below sig's last bit is nonzero
uint32_t round_pack(uint32_t sign, uint64_t sig, int exp2, bool inexact) {
  const int exponent = top_bit(sig) + exp2;
  const int lsb_exp = exponent >= -126 ? exponent - 23 : -149;
  const int shift = lsb_exp - exp2;
  uint64_t kept;
  if (shift <= 0) {
    kept = sig << -shift;
  } else if (shift >= 64) {
    kept = 0;
  } else {
    kept = sig >> shift;
    const uint64_t rest = sig & ((uint64_t{1} << shift) - 1);
    const uint64_t half = uint64_t{1} << (shift - 1);
    if (rest > half || (rest == half && (inexact || (kept & 1)))) {
      ++kept;
    }
  }
  if (exponent < -126) {
    // Subnormal grid; a carry into bit 23 gives the smallest normal
    return sign | static_cast<uint32_t>(kept);
  }
  int biased = exponent + 127;
  if (kept == (uint64_t{1} << 24)) {
    kept >>= 1;
    ++biased;
  }
  if (biased >= 255) {
    return sign | kExpMask;
  }
  return sign | (static_cast<uint32_t>(biased) << 23) | (static_cast<uint32_t>(kept) & kManMask);
}

}  // namespace

extern "C" unsigned int dm_ref_fp32_add(unsigned int a, unsigned int b) {
  volatile float x = to_float(flush(a));
  volatile float y = to_float(flush(b));
  return finish(x + y);
}

extern "C" unsigned int dm_ref_fp32_mul(unsigned int a, unsigned int b) {
  volatile float x = to_float(flush(a));
  volatile float y = to_float(flush(b));
  return finish(x * y);
}

// 1/a = 2^(23 - e) / m for a = m * 2^(e - 23), m the 24-bit significand
extern "C" unsigned int dm_ref_fp32_recip(unsigned int a) {
  const uint32_t bits = flush(a);
  const uint32_t sign = bits & kSign;
  if (is_nan(bits)) {
    return kQuietNan;
  }
  if ((bits & kExpMask) == kExpMask) {
    return sign;
  }
  if ((bits & kExpMask) == 0) {
    return sign | kExpMask;
  }
  const int e = static_cast<int>((bits & kExpMask) >> 23) - 127;
  const uint64_t m = (bits & kManMask) | 0x00800000u;
  const uint64_t numerator = uint64_t{1} << 62;
  const uint64_t quotient = numerator / m;
  const bool inexact = (numerator % m) != 0;
  return flush(round_pack(sign, quotient, 23 - e - 62, inexact));
}
