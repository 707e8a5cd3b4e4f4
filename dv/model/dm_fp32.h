// FP32 and FP16 arithmetic of the block: round to nearest even, subnormals read and written as zero
#pragma once

#include <cstdint>

namespace dm {
namespace fp {

constexpr uint32_t kQuietNan = 0x7FC00000u;
constexpr uint32_t kSign = 0x80000000u;
constexpr uint32_t kOne = 0x3F800000u;

inline bool is_nan(uint32_t a) { return (a & 0x7F800000u) == 0x7F800000u && (a & 0x7FFFFFu) != 0; }
inline bool is_inf(uint32_t a) { return (a & 0x7FFFFFFFu) == 0x7F800000u; }
inline bool is_finite(uint32_t a) { return (a & 0x7F800000u) != 0x7F800000u; }
inline bool is_subnormal(uint32_t a) { return (a & 0x7F800000u) == 0 && (a & 0x7FFFFFu) != 0; }
inline bool is_zero_or_subnormal(uint32_t a) { return (a & 0x7F800000u) == 0; }
// A normal number, not zero, subnormal, infinite or NaN
inline bool is_normal(uint32_t a) { return !is_zero_or_subnormal(a) && is_finite(a); }

// Subnormal inputs read as zero of the same sign
inline uint32_t flush(uint32_t a) { return is_subnormal(a) ? (a & kSign) : a; }

float to_float(uint32_t bits);
uint32_t from_float(float value);

uint32_t add(uint32_t a, uint32_t b);
inline uint32_t sub(uint32_t a, uint32_t b) { return add(a, b ^ kSign); }
uint32_t mul(uint32_t a, uint32_t b);
uint32_t recip(uint32_t a);

// v * 2^n exactly; at or above 2^128 an infinity, below 2^-126 a zero, of v's sign. A zero,
// infinite or NaN v is returned unchanged.
uint32_t ldexp(uint32_t v, int n);

// Compares with subnormals read as zero; +0 equals -0 and a NaN compares false
bool less(uint32_t a, uint32_t b);
bool greater(uint32_t a, uint32_t b);

// Exact integer to FP32 with round to nearest even (zero gives +0)
uint32_t from_int(__int128 value);

// FP16
float half_to_float(uint16_t h);
// FP32 value to FP16 with round to nearest even, IEEE subnormals and infinities; NaN gives 0x7E00
uint16_t float_to_half(float value);

}  // namespace fp
}  // namespace dm
