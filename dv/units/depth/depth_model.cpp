// Reference model of depth plane evaluation and the depth-stencil test, from the pixel
// specification. Groups are applied in submission order.
#include <cmath>
#include <cstdint>
#include <cstring>
#include <map>

#include "svdpi.h"

namespace {

typedef __int128 wide;
const int kFrac = 72;

std::map<int, uint32_t[16]> words;
uint32_t *word_at(int buffer, int bank, int addr) {
  return words[(buffer << 12) | (bank << 8) | addr];
}

bool is_nan(uint32_t v) { return ((v >> 23) & 255) == 255 && (v & 0x7FFFFF) != 0; }

// FP32 to fixed point with 72 fraction bits, nearest even, saturated at 2^15
wide to_fix(uint32_t v) {
  int sign = v >> 31, exponent = (v >> 23) & 255;
  uint32_t fraction = v & 0x7FFFFF;
  wide magnitude;
  double value;
  if (exponent == 255) {
    magnitude = wide(1) << (kFrac + 15);
  } else {
    uint64_t significand = exponent ? (fraction | 0x800000) : fraction;
    int e = exponent ? exponent : 1;
    // value = significand * 2^(e - 150); scaled = significand * 2^(e - 150 + 72)
    value = std::ldexp(double(significand), e - 150);
    if (value >= 32768.0) {
      magnitude = wide(1) << (kFrac + 15);
    } else {
      int shift = e - 150 + kFrac;
      if (shift >= 0) {
        magnitude = wide(significand) << shift;
      } else if (shift < -40) {
        magnitude = 0;
      } else {
        int n = -shift;
        uint64_t q = significand >> n;
        uint64_t rem = significand - (q << n);
        uint64_t half = uint64_t(1) << (n - 1);
        if (rem > half || (rem == half && (q & 1))) q++;
        magnitude = q;
      }
    }
  }
  return sign ? -magnitude : magnitude;
}

bool compare(int func, uint32_t a, uint32_t b) {
  switch (func) {
    case 0: return false;
    case 1: return a < b;
    case 2: return a == b;
    case 3: return a <= b;
    case 4: return a > b;
    case 5: return a != b;
    case 6: return a >= b;
    default: return true;
  }
}

uint32_t stencil_op(int op, uint32_t s, uint32_t ref) {
  switch (op) {
    case 1: return 0;
    case 2: return ref;
    case 3: return s == 255 ? 255 : s + 1;
    case 4: return s == 0 ? 0 : s - 1;
    case 5: return ~s & 255;
    case 6: return (s + 1) & 255;
    case 7: return (s - 1) & 255;
    default: return s;
  }
}

const int kOffX[4] = {-32, 96, -96, 32};
const int kOffY[4] = {-96, -32, 32, 96};

}  // namespace

extern "C" void depth_model_write(int buffer, int bank, int addr, const svBitVecVal *data) {
  uint32_t *w = word_at(buffer, bank, addr);
  for (int l = 0; l < 16; l++) w[l] = data[l];
}

extern "C" void depth_model_read(int buffer, int bank, int addr, svBitVecVal *data) {
  uint32_t *w = word_at(buffer, bank, addr);
  for (int l = 0; l < 16; l++) data[l] = w[l];
}

// Faces are packed as {func, fail, zfail, zpass, ref, read_mask, write_mask}
extern "C" void depth_model_group(int buffer, int block, int block_x, int block_y, int msaa4,
                                  int quad_valid, int qx, int qy, const svBitVecVal *coverage,
                                  int discard, int z_ref, int dzdx, int dzdy, int x_ref,
                                  int y_ref, int clamp, int front_facing, int depth_test,
                                  int depth_write, int depth_func, int stencil_enable,
                                  const int *front, const int *back, svBitVecVal *in_range,
                                  svBitVecVal *survive) {
  bool nan = is_nan(uint32_t(z_ref)) || is_nan(uint32_t(dzdx)) || is_nan(uint32_t(dzdy));
  wide fz = to_fix(uint32_t(z_ref)), fx = to_fix(uint32_t(dzdx)), fy = to_fix(uint32_t(dzdy));
  const wide one = wide(1) << kFrac;
  const int *face = front_facing ? front : back;
  in_range[0] = in_range[1] = 0;
  survive[0] = survive[1] = 0;
  for (int k = 0; k < 4; k++) {
    if (!(quad_valid >> k & 1)) continue;
    int x = (qx >> (2 * k)) & 3, y = (qy >> (2 * k)) & 3;
    int addr = (block << 2) | ((y >> 1) << 1) | (x >> 1);
    uint32_t cov = (coverage[k / 2] >> (16 * (k % 2))) & 0xFFFF;
    uint32_t *w = word_at(buffer, k, addr);
    for (int p = 0; p < 4; p++) {
      int px = 8 * block_x + 2 * x + (p & 1), py = 8 * block_y + 2 * y + (p >> 1);
      for (int s = 0; s < 4; s++) {
        int bit = 4 * p + s;
        if (!(cov >> bit & 1)) continue;
        if (!msaa4 && s != 0) continue;
        long sx = 256L * px + 128 + (msaa4 ? kOffX[s] : 0);
        long sy = 256L * py + 128 + (msaa4 ? kOffY[s] : 0);
        wide z = fz + fx * wide(sx - x_ref) + fy * wide(sy - y_ref);
        bool ok = !nan;
        if (clamp) {
          if (z < 0) z = 0;
          if (z > one) z = one;
        } else if (z < 0 || z > one) {
          ok = false;
        }
        if (!ok) continue;
        in_range[k / 2] |= 1u << (16 * (k % 2) + bit);
        if (discard >> (4 * k + p) & 1) continue;
        uint32_t d24 = uint32_t((z * wide(0xFFFFFF) + (wide(1) << (kFrac - 1))) >> kFrac);
        uint32_t stored = w[bit];
        uint32_t sd = stored & 0xFFFFFF, ss = stored >> 24;
        bool spass = true, dpass = true;
        if (stencil_enable) {
          spass = compare(face[0], face[4] & face[5], ss & face[5]);
        }
        if (depth_test) dpass = compare(depth_func, d24, sd);
        uint32_t ns = ss;
        if (stencil_enable) {
          int op = !spass ? face[1] : (!dpass ? face[2] : face[3]);
          uint32_t value = stencil_op(op, ss, face[4]);
          ns = (ss & ~uint32_t(face[6]) & 255) | (value & face[6]);
        }
        uint32_t nd = (depth_test && depth_write && spass && dpass) ? d24 : sd;
        w[bit] = (ns << 24) | nd;
        if (spass && dpass) survive[k / 2] |= 1u << (16 * (k % 2) + bit);
      }
    }
  }
}
