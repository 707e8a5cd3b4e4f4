// Reference model of the interpolator: exact depth rounded to FP32 and double-precision
// barycentrics, for the interp unit test

#include <cmath>
#include <cstdint>
#include <cstring>

namespace {

using i128 = __int128;
using u128 = unsigned __int128;

// Plane coefficient in units of 2^-72, truncated toward zero, saturated at 2^32
i128 fixed_coefficient(uint32_t bits) {
  const int exp = int((bits >> 23) & 0xFF);
  const bool neg = (bits >> 31) != 0;
  if (exp == 0) return 0;
  u128 mag;
  if (exp >= 159) {
    mag = (u128(1) << 104) - 1;
  } else {
    const u128 mant = u128((bits & 0x7FFFFF) | 0x800000);
    const int shift = exp - 78;  // value = mant * 2^(exp - 150) = mant * 2^(shift - 72)
    mag = (shift >= 0) ? (mant << shift) : ((-shift >= 64) ? u128(0) : (mant >> -shift));
  }
  return neg ? -i128(mag) : i128(mag);
}

// Round a value in units of 2^-72 to FP32, nearest even
uint32_t round_fixed(i128 value) {
  if (value == 0) return 0;
  const uint32_t sign = value < 0 ? 0x80000000u : 0;
  u128 mag = value < 0 ? u128(-value) : u128(value);
  int msb = 127;
  while (((mag >> msb) & 1) == 0) msb--;
  u128 q = mag;
  int shift = msb - 23;
  if (shift > 0) {
    const u128 rem = mag & ((u128(1) << shift) - 1);
    const u128 half = u128(1) << (shift - 1);
    q = mag >> shift;
    if (rem > half || (rem == half && (q & 1))) q++;
    if (q == (u128(1) << 24)) {
      q >>= 1;
      shift++;
    }
  } else {
    q = mag << -shift;
  }
  const int exp = msb + (shift - (msb - 23)) - 72 + 127;
  return sign | (uint32_t(exp) << 23) | (uint32_t(q) & 0x7FFFFF);
}

float as_float(uint32_t bits) {
  float f;
  std::memcpy(&f, &bits, 4);
  return f;
}

}  // namespace

extern "C" int ref_depth(int z_ref, int dzdx, int dzdy, int x_ref, int y_ref, int clamp, int sx,
                         int sy) {
  const i128 z = fixed_coefficient(uint32_t(z_ref)) +
                 fixed_coefficient(uint32_t(dzdx)) * i128(int64_t(sx) - x_ref) +
                 fixed_coefficient(uint32_t(dzdy)) * i128(int64_t(sy) - y_ref);
  uint32_t r = round_fixed(z);
  if (clamp) {
    if (z < 0) r = 0;
    else if (z > (i128(1) << 72)) r = 0x3F800000u;
  }
  return int(r);
}

// Largest barycentric error of one pixel; returns 1 when the bound applies (centre inside,
// weights normal)
extern "C" int ref_bary(long long e0, long long e1, long long e2, long long a0, long long a1,
                        long long a2, long long b0, long long b1v, long long b2v, int col, int row,
                        int s0, int s1, int s2, int dut_b1, int dut_b2, double* error) {
  const long long e[3] = {e0 + 256 * a0 * col + 256 * b0 * row,
                          e1 + 256 * a1 * col + 256 * b1v * row,
                          e2 + 256 * a2 * col + 256 * b2v * row};
  const double s[3] = {as_float(uint32_t(s0)), as_float(uint32_t(s1)), as_float(uint32_t(s2))};
  double w[3];
  bool bounded = true;
  for (int i = 0; i < 3; i++) {
    w[i] = double(e[i]) * s[i];
    if (e[i] < 0) bounded = false;
    if (w[i] != 0.0 && std::fabs(w[i]) < std::ldexp(1.0, -126)) bounded = false;
  }
  const double sum = w[0] + w[1] + w[2];
  if (sum == 0.0) bounded = false;
  const double d1 = std::fabs(double(as_float(uint32_t(dut_b1))) - w[1] / sum);
  const double d2 = std::fabs(double(as_float(uint32_t(dut_b2))) - w[2] / sum);
  *error = bounded ? (d1 > d2 ? d1 : d2) : 0.0;
  if (bounded && !(*error <= 1.0)) *error = 1.0;  // NaN in the design's output
  return bounded ? 1 : 0;
}
