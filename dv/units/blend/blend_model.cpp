// Reference model of blend and the tile buffer colour layout, written from the pixel specification
#include <cmath>
#include <cstdint>
#include <cstring>
#include <map>

#include "svdpi.h"

namespace {

enum Format { RGBA8 = 0, RGB10A2 = 1, RGBA16F = 2 };

struct BlendState {
  int enable, src_rgb, dst_rgb, eq_rgb, src_alpha, dst_alpha, eq_alpha, write_mask;
};

// Words of both buffers: key = (buffer, bank, address)
std::map<int, uint32_t[16]> words;
uint32_t *word_at(int buffer, int bank, int addr) {
  return words[(buffer << 12) | (bank << 8) | addr];
}

// Word of each bank that the last beat changed, or -1
int touched[4] = {-1, -1, -1, -1};

double half_value(uint16_t h) {
  int sign = h >> 15, exponent = (h >> 10) & 31, fraction = h & 1023;
  double v;
  if (exponent == 31) v = fraction ? NAN : INFINITY;
  else if (exponent == 0) v = std::ldexp(fraction, -24);
  else v = std::ldexp(1024 + fraction, exponent - 25);
  return sign ? -v : v;
}

uint16_t to_half(float f) {
  if (std::isnan(f)) return 0x7E00;
  _Float16 h = static_cast<_Float16>(f);
  uint16_t bits;
  std::memcpy(&bits, &h, 2);
  return bits;
}

// Normalized channel helpers
int quantize(uint16_t h, int max) {
  double c = half_value(h);
  if (std::isnan(c)) return 0;
  if (c < 0) c = 0;
  if (c > 1) c = 1;
  return static_cast<int>(std::floor(c * max + 0.5));
}

int channel_max(int format, int c) {
  if (format == RGBA8) return 255;
  return c == 3 ? 3 : 1023;
}

void unpack(uint32_t word, int format, int out[4]) {
  if (format == RGBA8) {
    for (int c = 0; c < 4; c++) out[c] = (word >> (8 * c)) & 255;
  } else {
    out[0] = word & 1023;
    out[1] = (word >> 10) & 1023;
    out[2] = (word >> 20) & 1023;
    out[3] = word >> 30;
  }
}

uint32_t pack(const int in[4], int format) {
  if (format == RGBA8) {
    return uint32_t(in[0]) | uint32_t(in[1]) << 8 | uint32_t(in[2]) << 16 | uint32_t(in[3]) << 24;
  }
  return uint32_t(in[0]) | uint32_t(in[1]) << 10 | uint32_t(in[2]) << 20 | uint32_t(in[3]) << 30;
}

uint32_t blend_unorm(uint32_t stored, uint64_t source, uint64_t constant, const BlendState &b,
                     int format) {
  int d[4], out[4];
  unpack(stored, format, d);
  for (int c = 0; c < 4; c++) {
    int m = channel_max(format, c);
    uint16_t sh = source >> (16 * c), ch = constant >> (16 * c);
    int s = quantize(sh, m), k = quantize(ch, m);
    int sa = quantize(source >> 48, m), ka = quantize(constant >> 48, m);
    int da = (c == 3) ? d[3] : (format == RGB10A2 ? d[3] * 341 : d[3]);
    int factors[2];
    int codes[2] = {c == 3 ? b.src_alpha : b.src_rgb, c == 3 ? b.dst_alpha : b.dst_rgb};
    for (int i = 0; i < 2; i++) {
      int f = 0;
      switch (codes[i]) {
        case 1: f = m; break;
        case 2: f = s; break;
        case 3: f = m - s; break;
        case 4: f = d[c]; break;
        case 5: f = m - d[c]; break;
        case 6: f = sa; break;
        case 7: f = m - sa; break;
        case 8: f = da; break;
        case 9: f = m - da; break;
        case 10: f = k; break;
        case 11: f = m - k; break;
        case 12: f = ka; break;
        case 13: f = m - ka; break;
        case 14: f = (c == 3) ? m : std::min(sa, m - da); break;
        default: f = 0;
      }
      factors[i] = f;
    }
    int eq = c == 3 ? b.eq_alpha : b.eq_rgb;
    int result;
    if (!b.enable) {
      result = s;
    } else if (eq == 3) {
      result = std::min(s, d[c]);
    } else if (eq == 4) {
      result = std::max(s, d[c]);
    } else {
      long t;
      long ps = long(s) * factors[0], pd = long(d[c]) * factors[1];
      if (eq == 1) t = ps - pd;
      else if (eq == 2) t = pd - ps;
      else t = ps + pd;
      if (t < 0) t = 0;
      if (t > long(m) * m) t = long(m) * m;
      result = static_cast<int>((2 * t + m) / (2 * m));
    }
    out[c] = (b.write_mask >> c & 1) ? result : d[c];
  }
  return pack(out, format);
}

uint64_t blend_half(uint64_t stored, uint64_t source, uint64_t constant, const BlendState &b) {
  uint64_t out = 0;
  for (int c = 0; c < 4; c++) {
    uint16_t sh = source >> (16 * c), dh = stored >> (16 * c), kh = constant >> (16 * c);
    float s = half_value(sh), d = half_value(dh), k = half_value(kh);
    float sa = half_value(source >> 48), da = half_value(stored >> 48);
    float ka = half_value(constant >> 48);
    int codes[2] = {c == 3 ? b.src_alpha : b.src_rgb, c == 3 ? b.dst_alpha : b.dst_rgb};
    float factors[2];
    for (int i = 0; i < 2; i++) {
      float f = 0.0f;
      switch (codes[i]) {
        case 1: f = 1.0f; break;
        case 2: f = s; break;
        case 3: f = 1.0f - s; break;
        case 4: f = d; break;
        case 5: f = 1.0f - d; break;
        case 6: f = sa; break;
        case 7: f = 1.0f - sa; break;
        case 8: f = da; break;
        case 9: f = 1.0f - da; break;
        case 10: f = k; break;
        case 11: f = 1.0f - k; break;
        case 12: f = ka; break;
        case 13: f = 1.0f - ka; break;
        case 14: {
          float one_minus = 1.0f - da;
          f = (c == 3) ? 1.0f : (sa < one_minus ? sa : one_minus);
          break;
        }
        default: f = 0.0f;
      }
      factors[i] = f;
    }
    int eq = c == 3 ? b.eq_alpha : b.eq_rgb;
    uint16_t result;
    if (!(b.write_mask >> c & 1)) {
      result = dh;
    } else if (!b.enable) {
      result = sh;
    } else {
      volatile float ps = s * factors[0];
      volatile float pd = d * factors[1];
      float value;
      if (eq == 3) value = (s < d) ? s : d;
      else if (eq == 4) value = (s > d) ? s : d;
      else if (eq == 1) value = ps - pd;
      else if (eq == 2) value = pd - ps;
      else value = ps + pd;
      result = to_half(value);
    }
    out |= uint64_t(result) << (16 * c);
  }
  return out;
}

}  // namespace

extern "C" void blend_model_write(int buffer, int bank, int addr, const svBitVecVal *data) {
  uint32_t *w = word_at(buffer, bank, addr);
  for (int l = 0; l < 16; l++) w[l] = data[l];
}

extern "C" int blend_model_touched(int bank) { return touched[bank]; }

extern "C" void blend_model_read(int buffer, int bank, int addr, svBitVecVal *data) {
  uint32_t *w = word_at(buffer, bank, addr);
  for (int l = 0; l < 16; l++) data[l] = w[l];
}

// One retired beat: every covered, kept sample of the target is blended in place
extern "C" void blend_model_beat(int buffer, int block, int msaa4, int formats, int target,
                                 int quad_valid, int qx, int qy, const svBitVecVal *coverage,
                                 int discard, int enable, int src_rgb, int dst_rgb, int eq_rgb,
                                 int src_alpha, int dst_alpha, int eq_alpha, int write_mask,
                                 long long constant, const svBitVecVal *color) {
  BlendState b{enable, src_rgb, dst_rgb, eq_rgb, src_alpha, dst_alpha, eq_alpha, write_mask};
  int format = (formats >> (2 * target)) & 3;
  int base = 0;
  for (int u = 0; u < target; u++) base += (((formats >> (2 * u)) & 3) == RGBA16F) ? 2 : 1;
  for (int k = 0; k < 4; k++) touched[k] = -1;
  if (write_mask == 0) return;
  for (int k = 0; k < 4; k++) {
    if (!(quad_valid >> k & 1)) continue;
    int x = (qx >> (2 * k)) & 3, y = (qy >> (2 * k)) & 3;
    int index = (block << 2) | ((y >> 1) << 1) | (x >> 1);
    uint32_t cov = (coverage[k / 2] >> (16 * (k % 2))) & 0xFFFF;
    for (int p = 0; p < 4; p++) {
      if (discard >> (4 * k + p) & 1) continue;
      uint64_t source = uint64_t(color[2 * (4 * k + p)]) | uint64_t(color[2 * (4 * k + p) + 1]) << 32;
      for (int s = 0; s < (msaa4 ? 4 : 1); s++) {
        if (!(cov >> (4 * p + s) & 1)) continue;
        int layer, lane;
        if (!msaa4) {
          layer = target;
          lane = 4 * p;
        } else if (format == RGBA16F) {
          layer = base + s / 2;
          lane = 4 * p + 2 * (s % 2);
        } else {
          layer = base;
          lane = 4 * p + s;
        }
        int addr = ((layer & 3) << 6) | ((((index >> 5) & 1) | ((layer >> 2) & 1)) << 5) |
                   ((((index >> 4) & 1) | ((layer >> 3) & 1)) << 4) | (index & 15);
        uint32_t *w = word_at(buffer, k, addr);
        touched[k] = addr;
        if (format == RGBA16F) {
          uint64_t stored = uint64_t(w[lane]) | uint64_t(w[lane + 1]) << 32;
          uint64_t result = blend_half(stored, source, uint64_t(constant), b);
          w[lane] = uint32_t(result);
          w[lane + 1] = uint32_t(result >> 32);
        } else {
          w[lane] = blend_unorm(w[lane], source, uint64_t(constant), b, format);
        }
      }
    }
  }
}
