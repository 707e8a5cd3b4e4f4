// Deterministic fragment shader model
#include "dm_shader.h"

namespace dm {

static uint64_t mix64(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

static uint64_t pixel_hash(uint16_t draw_id, const uint32_t idx[3], uint32_t px, uint32_t py,
                           uint64_t salt) {
  uint64_t h = mix64(salt ^ draw_id);
  h = mix64(h ^ idx[0]);
  h = mix64(h ^ (uint64_t(idx[1]) << 32) ^ idx[2]);
  return mix64(h ^ (uint64_t(px) << 32) ^ py);
}

// One FP16 channel from 16 random bits. 7 in 8 values lie in [0, 1]: zero, one, or a random
// significand with exponent 2^-15 to 2^-1 (subnormal halves included). The rest are negative
// or in [1, 4).
static uint16_t channel(uint32_t r) {
  const uint32_t pick = r & 0xF;
  const uint32_t mantissa = (r >> 4) & 0x3FF;
  const uint32_t level = (r >> 14) & 0xF;
  if (pick == 0) return 0x0000;
  if (pick == 1) return 0x3C00;
  if (pick == 2) return uint16_t(0x8000 | (uint32_t(10 + (level & 3)) << 10) | mantissa);
  if (pick == 3) return uint16_t((uint32_t(15 + (level & 1)) << 10) | mantissa);
  if (pick == 4 && level == 0) return uint16_t(mantissa);  // subnormal half
  // Mostly mid-range values, weighted toward the top of [0, 1)
  const uint32_t exponent = 14 - (level < 8 ? 0 : level < 12 ? 1 : level - 10);
  return uint16_t((exponent << 10) | mantissa);
}

uint64_t shade_color(uint16_t draw_id, const uint32_t idx[3], uint32_t px, uint32_t py,
                     unsigned target) {
  const uint64_t h = pixel_hash(draw_id, idx, px, py, 0xC0105EEDull + target);
  const uint64_t g = mix64(h);
  uint64_t color = 0;
  for (unsigned c = 0; c < 4; c++) {
    const uint32_t r = uint32_t((h >> (16 * c)) & 0xFFFF) | (uint32_t((g >> (8 * c)) & 0xF) << 16);
    color |= uint64_t(channel(r)) << (16 * c);
  }
  return color;
}

bool shade_discard(uint16_t draw_id, const uint32_t idx[3], uint32_t px, uint32_t py) {
  return pixel_hash(draw_id, idx, px, py, 0xD15CA4Dull) % 10 < 3;
}

}  // namespace dm
