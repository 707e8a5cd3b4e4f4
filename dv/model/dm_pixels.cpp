// Depth, stencil, blend and resolve arithmetic
#include <algorithm>
#include <cmath>
#include <stdexcept>

#include "dm_fp32.h"
#include "dm_stages.h"

namespace dm {

// Depth

constexpr int kDepthFrac = 72;

// v rounded to a multiple of 2^-72, ties to even, saturated to +-2^15
static __int128 depth_fixed(uint32_t v, bool* nan) {
  if (fp::is_nan(v)) {
    *nan = true;
    return 0;
  }
  const bool negative = (v & fp::kSign) != 0;
  const __int128 saturated = static_cast<__int128>(1) << (15 + kDepthFrac);
  if (fp::is_zero_or_subnormal(v)) return 0;
  const int biased = int((v >> 23) & 0xFF);
  if (fp::is_inf(v) || biased - 127 >= 15) return negative ? -saturated : saturated;

  // v = m * 2^(biased - 150)
  const __int128 m = (v & 0x7FFFFFu) | 0x800000u;
  const int shift = biased - 150 + kDepthFrac;
  __int128 magnitude;
  if (shift >= 0) {
    magnitude = m << shift;
  } else if (-shift >= 26) {
    magnitude = 0;  // below a quarter of the last place
  } else {
    const int right = -shift;
    magnitude = m >> right;
    const __int128 rest = m & ((static_cast<__int128>(1) << right) - 1);
    const __int128 half = static_cast<__int128>(1) << (right - 1);
    if (rest > half || (rest == half && (magnitude & 1))) magnitude++;
  }
  return negative ? -magnitude : magnitude;
}

DepthPlane depth_plane(uint32_t z_ref, uint32_t dzdx, uint32_t dzdy, int64_t x_ref, int64_t y_ref,
                       bool clamp) {
  DepthPlane plane;
  plane.z_ref = depth_fixed(z_ref, &plane.nan);
  plane.dzdx = depth_fixed(dzdx, &plane.nan);
  plane.dzdy = depth_fixed(dzdy, &plane.nan);
  plane.x_ref = x_ref;
  plane.y_ref = y_ref;
  plane.clamp = clamp;
  return plane;
}

DepthPlane depth_plane(const ScreenRecord& record) {
  return depth_plane(record.z_ref, record.dzdx, record.dzdy, record.vx[0], record.vy[0],
                     record.clamp);
}

bool sample_depth(const DepthPlane& plane, int64_t sx, int64_t sy, uint32_t* d24) {
  if (plane.nan) return false;
  const __int128 one = static_cast<__int128>(1) << kDepthFrac;
  __int128 z = plane.z_ref + plane.dzdx * (sx - plane.x_ref) + plane.dzdy * (sy - plane.y_ref);
  if (plane.clamp) {
    z = std::min(std::max(z, static_cast<__int128>(0)), one);
  } else if (z < 0 || z > one) {
    return false;
  }
  // floor(Z (2^24 - 1) + 1/2)
  const __int128 scaled = z * ((1 << 24) - 1) + (static_cast<__int128>(1) << (kDepthFrac - 1));
  *d24 = uint32_t(scaled >> kDepthFrac);
  return true;
}

bool compare_passes(uint8_t func, uint32_t incoming, uint32_t stored) {
  switch (func & 7) {
    case CMP_NEVER: return false;
    case CMP_LESS: return incoming < stored;
    case CMP_EQUAL: return incoming == stored;
    case CMP_LEQUAL: return incoming <= stored;
    case CMP_GREATER: return incoming > stored;
    case CMP_NOTEQUAL: return incoming != stored;
    case CMP_GEQUAL: return incoming >= stored;
    default: return true;
  }
}

uint8_t stencil_apply(uint8_t op, uint8_t s, uint8_t ref_value) {
  switch (op & 7) {
    case SOP_KEEP: return s;
    case SOP_ZERO: return 0;
    case SOP_REPLACE: return ref_value;
    case SOP_INCR_SAT: return s == 255 ? 255 : uint8_t(s + 1);
    case SOP_DECR_SAT: return s == 0 ? 0 : uint8_t(s - 1);
    case SOP_INVERT: return uint8_t(~s);
    case SOP_INCR_WRAP: return uint8_t(s + 1);
    default: return uint8_t(s - 1);
  }
}

// Colour channels

struct ChannelLayout {
  unsigned lsb[4];
  unsigned bits[4];
};

static ChannelLayout layout(uint8_t format) {
  if (format == FMT_RGB10A2) return {{0, 10, 20, 30}, {10, 10, 10, 2}};
  if (format == FMT_RGBA16F) return {{0, 16, 32, 48}, {16, 16, 16, 16}};
  return {{0, 8, 16, 24}, {8, 8, 8, 8}};
}

static uint32_t channel_of(uint64_t value, const ChannelLayout& l, unsigned c) {
  return uint32_t((value >> l.lsb[c]) & ((uint64_t(1) << l.bits[c]) - 1));
}

static uint64_t with_channel(uint64_t value, const ChannelLayout& l, unsigned c, uint64_t channel) {
  const uint64_t mask = ((uint64_t(1) << l.bits[c]) - 1) << l.lsb[c];
  return (value & ~mask) | ((channel << l.lsb[c]) & mask);
}

static uint16_t half_of(uint64_t color, unsigned c) { return uint16_t(color >> (16 * c)); }

// FP16 to an integer in [0, M]: floor(clamp(c, 0, 1) M + 1/2)
static int64_t quantize(uint16_t h, int64_t max) {
  const float c = fp::half_to_float(h);
  if (std::isnan(c)) return 0;
  const double clamped = std::min(std::max(double(c), 0.0), 1.0);
  return int64_t(std::floor(clamped * double(max) + 0.5));
}

// Normalized blend of one channel
static uint32_t blend_unorm(const BlendTarget& blend, unsigned c, uint64_t source,
                            uint64_t constant, uint64_t stored, const ChannelLayout& l) {
  const int64_t max = (int64_t(1) << l.bits[c]) - 1;
  const int64_t alpha_max = (int64_t(1) << l.bits[3]) - 1;
  const int64_t s = quantize(half_of(source, c), max);
  if (!blend.enable) return uint32_t(s);

  const bool alpha = c == 3;
  const int64_t d = channel_of(stored, l, c);
  const int64_t sa = quantize(half_of(source, 3), max);
  const int64_t ca = quantize(half_of(constant, 3), max);
  const int64_t cc = quantize(half_of(constant, c), max);
  const int64_t da = int64_t(channel_of(stored, l, 3)) * (max / alpha_max);

  auto factor = [&](uint8_t code) -> int64_t {
    switch (code) {
      case BF_ZERO: return 0;
      case BF_ONE: return max;
      case BF_SRC_COLOR: return alpha ? sa : s;
      case BF_ONE_MINUS_SRC_COLOR: return max - (alpha ? sa : s);
      case BF_DST_COLOR: return alpha ? da : d;
      case BF_ONE_MINUS_DST_COLOR: return max - (alpha ? da : d);
      case BF_SRC_ALPHA: return sa;
      case BF_ONE_MINUS_SRC_ALPHA: return max - sa;
      case BF_DST_ALPHA: return da;
      case BF_ONE_MINUS_DST_ALPHA: return max - da;
      case BF_CONSTANT_COLOR: return alpha ? ca : cc;
      case BF_ONE_MINUS_CONSTANT_COLOR: return max - (alpha ? ca : cc);
      case BF_CONSTANT_ALPHA: return ca;
      case BF_ONE_MINUS_CONSTANT_ALPHA: return max - ca;
      case BF_SRC_ALPHA_SATURATE: return alpha ? max : std::min(sa, max - da);
      default: return 0;
    }
  };

  const uint8_t eq = alpha ? blend.eq_alpha : blend.eq_rgb;
  if (eq == BEQ_MIN) return uint32_t(std::min(s, d));
  if (eq == BEQ_MAX) return uint32_t(std::max(s, d));
  const int64_t fs = factor(alpha ? blend.src_alpha : blend.src_rgb);
  const int64_t fd = factor(alpha ? blend.dst_alpha : blend.dst_rgb);
  int64_t t;
  if (eq == BEQ_SUBTRACT) {
    t = s * fs - d * fd;
  } else if (eq == BEQ_REVERSE_SUBTRACT) {
    t = d * fd - s * fs;
  } else {
    t = s * fs + d * fd;
  }
  t = std::min(std::max(t, int64_t(0)), max * max);
  return uint32_t((2 * t + max) / (2 * max));
}

// FP16 blend of one channel in FP32 arithmetic
static uint16_t blend_half(const BlendTarget& blend, unsigned c, uint64_t source,
                           uint64_t constant, uint64_t stored) {
  const uint16_t source_bits = half_of(source, c);
  if (!blend.enable) return source_bits;

  const bool alpha = c == 3;
  auto f32 = [](uint16_t h) { return fp::from_float(fp::half_to_float(h)); };
  const uint32_t s = f32(source_bits);
  const uint32_t d = f32(half_of(stored, c));
  const uint32_t sa = f32(half_of(source, 3));
  const uint32_t da = f32(half_of(stored, 3));
  const uint32_t cc = f32(half_of(constant, c));
  const uint32_t ca = f32(half_of(constant, 3));
  auto one_minus = [](uint32_t x) { return fp::sub(fp::kOne, x); };

  auto factor = [&](uint8_t code) -> uint32_t {
    switch (code) {
      case BF_ZERO: return 0;
      case BF_ONE: return fp::kOne;
      case BF_SRC_COLOR: return alpha ? sa : s;
      case BF_ONE_MINUS_SRC_COLOR: return one_minus(alpha ? sa : s);
      case BF_DST_COLOR: return alpha ? da : d;
      case BF_ONE_MINUS_DST_COLOR: return one_minus(alpha ? da : d);
      case BF_SRC_ALPHA: return sa;
      case BF_ONE_MINUS_SRC_ALPHA: return one_minus(sa);
      case BF_DST_ALPHA: return da;
      case BF_ONE_MINUS_DST_ALPHA: return one_minus(da);
      case BF_CONSTANT_COLOR: return alpha ? ca : cc;
      case BF_ONE_MINUS_CONSTANT_COLOR: return one_minus(alpha ? ca : cc);
      case BF_CONSTANT_ALPHA: return ca;
      case BF_ONE_MINUS_CONSTANT_ALPHA: return one_minus(ca);
      case BF_SRC_ALPHA_SATURATE: {
        if (alpha) return fp::kOne;
        const uint32_t x = sa;
        const uint32_t y = one_minus(da);
        return fp::less(x, y) ? x : y;
      }
      default: return 0;
    }
  };

  const uint8_t eq = alpha ? blend.eq_alpha : blend.eq_rgb;
  uint32_t result;
  if (eq == BEQ_MIN) {
    result = fp::less(s, d) ? s : d;
  } else if (eq == BEQ_MAX) {
    result = fp::greater(s, d) ? s : d;
  } else {
    const uint32_t src_term = fp::mul(s, factor(alpha ? blend.src_alpha : blend.src_rgb));
    const uint32_t dst_term = fp::mul(d, factor(alpha ? blend.dst_alpha : blend.dst_rgb));
    if (eq == BEQ_SUBTRACT) {
      result = fp::sub(src_term, dst_term);
    } else if (eq == BEQ_REVERSE_SUBTRACT) {
      result = fp::sub(dst_term, src_term);
    } else {
      result = fp::add(src_term, dst_term);
    }
  }
  return fp::float_to_half(fp::to_float(result));
}

uint64_t blend_color(uint8_t format, const BlendTarget& blend, uint64_t constant,
                     uint64_t source, uint64_t stored) {
  const ChannelLayout l = layout(format);
  uint64_t out = stored;
  for (unsigned c = 0; c < 4; c++) {
    if (((blend.write_mask >> c) & 1) == 0) continue;
    uint64_t channel;
    if (format == FMT_RGBA16F) {
      channel = blend_half(blend, c, source, constant, stored);
    } else {
      channel = blend_unorm(blend, c, source, constant, stored, l);
    }
    out = with_channel(out, l, c, channel);
  }
  if (format != FMT_RGBA16F) out &= 0xFFFFFFFFull;
  return out;
}

// MSAA resolve

uint64_t resolve_color(uint8_t format, const uint64_t samples[4]) {
  const ChannelLayout l = layout(format);
  uint64_t out = 0;
  for (unsigned c = 0; c < 4; c++) {
    uint64_t channel;
    if (format == FMT_RGBA16F) {
      uint32_t x[4];
      for (unsigned s = 0; s < 4; s++) x[s] = fp::from_float(fp::half_to_float(half_of(samples[s], c)));
      const uint32_t sum = fp::add(fp::add(x[0], x[1]), fp::add(x[2], x[3]));
      const uint32_t mean = fp::mul(sum, 0x3E800000u);  // 0.25
      channel = fp::float_to_half(fp::to_float(mean));
    } else {
      uint64_t total = 2;
      for (unsigned s = 0; s < 4; s++) total += channel_of(samples[s], l, c);
      channel = total / 4;
    }
    out = with_channel(out, l, c, channel);
  }
  return out;
}

uint64_t resolve_clear(uint8_t format, uint64_t clear) {
  const uint64_t samples[4] = {clear, clear, clear, clear};
  return resolve_color(format, samples);
}

}  // namespace dm
