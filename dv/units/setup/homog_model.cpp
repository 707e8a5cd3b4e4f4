// Reference model of the homogeneous path, written from the assembly and setup specifications

#include "homog_model.h"

#include <algorithm>
#include <cmath>
#include <cstring>

namespace homog {

using geometry::bits_float;
using geometry::float_bits;
using geometry::fp_add;
using geometry::fp_mul;
using geometry::fp_recip;

namespace {

bool finite_bits(uint32_t u) { return ((u >> 23) & 0xff) != 0xff; }

float daz(uint32_t u) {
  if (((u >> 23) & 0xff) == 0) u &= 0x80000000u;
  return bits_float(u);
}

int bit_length(wide_t n) {
  unsigned __int128 m = n < 0 ? -static_cast<unsigned __int128>(n) : static_cast<unsigned __int128>(n);
  int bits = 0;
  while (m != 0) {
    bits++;
    m >>= 1;
  }
  return bits;
}

wide_t abs_wide(wide_t n) { return n < 0 ? -n : n; }

// Division by 2^s truncated toward zero
wide_t truncate(wide_t n, int s) {
  wide_t m = abs_wide(n) >> s;
  return n < 0 ? -m : m;
}

bool fp_less_equal(uint32_t a, uint32_t b) { return bits_float(a) <= bits_float(b); }

}  // namespace

Vertex transform(uint32_t xb, uint32_t yb, uint32_t zb, uint32_t wb, const Viewport &vp,
                 Flags *flags) {
  Vertex v;
  Flags f;
  v.z = zb;
  v.w_clip = wb;
  f.nonfinite = !(finite_bits(xb) && finite_bits(yb) && finite_bits(zb) && finite_bits(wb));
  const float x = daz(xb), y = daz(yb), z = daz(zb), w = daz(wb);

  // Screen position and snapping
  const uint32_t rw = fp_recip(float_bits(w));
  const uint32_t xs = fp_add(fp_mul(fp_mul(float_bits(x), rw), vp.x_scale), vp.x_offset);
  const uint32_t ys = fp_add(fp_mul(fp_mul(float_bits(y), rw), vp.y_scale), vp.y_offset);
  bool in_band = finite_bits(xs) && finite_bits(ys);
  int64_t fixed[2] = {0, 0};
  const uint32_t screen[2] = {xs, ys};
  for (int k = 0; k < 2 && in_band; k++) {
    const double scaled = static_cast<double>(bits_float(screen[k])) * 256.0;
    if (std::fabs(scaled) > 1e9) {
      in_band = false;
      break;
    }
    fixed[k] = static_cast<int64_t>(std::nearbyint(scaled));
    if (fixed[k] < -(int64_t{8192} << 8) || fixed[k] > (int64_t{8192} << 8) - 1) in_band = false;
  }
  f.w_positive = w > 0.0f;
  v.snapped = !f.nonfinite && f.w_positive && in_band;

  int outside = 0;
  if (x > w) outside |= 1;
  if (x < -w) outside |= 2;
  if (y > w) outside |= 4;
  if (y < -w) outside |= 8;
  if (z < 0.0f) outside |= 16;
  if (z > w) outside |= 32;
  f.outside = outside;

  // Homogeneous coordinates and the triple
  const uint32_t xh = fp_add(fp_mul(float_bits(x), vp.x_scale), fp_mul(float_bits(w), vp.x_offset));
  const uint32_t yh = fp_add(fp_mul(float_bits(y), vp.y_scale), fp_mul(float_bits(w), vp.y_offset));
  f.homog_finite = finite_bits(xh) && finite_bits(yh);
  if (v.snapped) {
    v.x = fixed[0];
    v.y = fixed[1];
    v.w = 1;
    v.scale_exp = 0;
  } else {
    const double comp[3] = {256.0 * bits_float(xh), 256.0 * bits_float(yh), static_cast<double>(w)};
    bool any = false;
    int largest = 0;
    for (double c : comp) {
      if (c == 0.0 || !std::isfinite(c)) continue;
      const int e = std::ilogb(c);
      if (!any || e > largest) largest = e;
      any = true;
    }
    const int k = any ? std::min(39 - largest, 159) : 0;
    int64_t t[3] = {0, 0, 0};
    if (f.homog_finite) {
      for (int c = 0; c < 3; c++) t[c] = static_cast<int64_t>(std::nearbyint(std::ldexp(comp[c], k)));
    }
    v.x = t[0];
    v.y = t[1];
    v.w = t[2];
    v.scale_exp = (k + 96) & 0xff;
  }
  if (flags) *flags = f;
  return v;
}

wide_t determinant(const Vertex v[3]) {
  wide_t det = 0;
  for (int i = 0; i < 3; i++) {
    const int j = (i + 1) % 3, k = (i + 2) % 3;
    det += static_cast<wide_t>(v[i].x) * (static_cast<wide_t>(v[j].y) * v[k].w -
                                           static_cast<wide_t>(v[k].y) * v[j].w);
  }
  return det;
}

int classify(const Vertex v[3], const Flags f[3], wide_t *det) {
  if (f[0].nonfinite || f[1].nonfinite || f[2].nonfinite) return 1;
  if (f[0].outside & f[1].outside & f[2].outside) return 2;
  const bool homogeneous = !(v[0].snapped && v[1].snapped && v[2].snapped);
  if (homogeneous) {
    for (int i = 0; i < 3; i++) {
      if (!v[i].snapped && !f[i].homog_finite) return 1;
    }
    if (!f[0].w_positive && !f[1].w_positive && !f[2].w_positive) return 2;
  }
  *det = determinant(v);
  return (*det == 0) ? 3 : 0;
}

uint32_t to_float(wide_t n) {
  if (n == 0) return 0;
  const bool negative = n < 0;
  unsigned __int128 m = negative ? -static_cast<unsigned __int128>(n) : static_cast<unsigned __int128>(n);
  int p = 127;
  while (!((m >> p) & 1)) p--;
  uint64_t mantissa;
  int exponent = p;
  if (p <= 23) {
    mantissa = static_cast<uint64_t>(m << (23 - p));
  } else {
    const int shift = p - 23;
    unsigned __int128 q = m >> shift;
    const unsigned __int128 rest = m & ((static_cast<unsigned __int128>(1) << shift) - 1);
    const unsigned __int128 half = static_cast<unsigned __int128>(1) << (shift - 1);
    if (rest > half || (rest == half && (q & 1))) q++;
    if (q >> 24) {
      q >>= 1;
      exponent++;
    }
    mantissa = static_cast<uint64_t>(q);
  }
  return (negative ? 0x80000000u : 0u) | (static_cast<uint32_t>(exponent + 127) << 23) |
         (static_cast<uint32_t>(mantissa) & 0x7fffffu);
}

uint32_t scale_by(uint32_t value, int power) {
  const int field = (value >> 23) & 0xff;
  if (field == 0 || field == 0xff) return value;
  const int e = field + power;
  if (e >= 255) return (value & 0x80000000u) | 0x7f800000u;
  if (e <= 0) return value & 0x80000000u;
  return (value & 0x807fffffu) | (static_cast<uint32_t>(e) << 23);
}

Result setup(const Vertex v[3], int width, int height) {
  Result r;
  r.det = determinant(v);
  const bool negative = r.det < 0;

  // Exact edges, normalized and reduced
  for (int i = 0; i < 3; i++) {
    const int j = (i + 1) % 3, k = (i + 2) % 3;
    const wide_t a = static_cast<wide_t>(v[j].y) * v[k].w - static_cast<wide_t>(v[k].y) * v[j].w;
    const wide_t b = static_cast<wide_t>(v[k].x) * v[j].w - static_cast<wide_t>(v[j].x) * v[k].w;
    const wide_t c = static_cast<wide_t>(v[j].x) * v[k].y - static_cast<wide_t>(v[k].x) * v[j].y;
    r.exact_a[i] = a;
    r.exact_b[i] = b;
    r.exact_c[i] = c;
    const wide_t na = negative ? -a : a, nb = negative ? -b : b, nc = negative ? -c : c;
    const int s = std::max({0, bit_length(na) - 31, bit_length(nb) - 31, bit_length(nc) - 55});
    r.shift[i] = s;
    r.edge[i].a = static_cast<int64_t>(truncate(na, s));
    r.edge[i].b = static_cast<int64_t>(truncate(nb, s));
    r.edge[i].c = static_cast<int64_t>(truncate(nc, s));
    r.edge[i].tie = (r.edge[i].a > 0) || (r.edge[i].a == 0 && r.edge[i].b > 0);
  }

  // Box: the render area
  if (width > 0 && height > 0) {
    r.box.x0 = 0;
    r.box.y0 = 0;
    r.box.x1 = width - 1;
    r.box.y1 = height - 1;
  }

  // Perspective weights
  uint32_t recip[3];
  int t[3];
  for (int i = 0; i < 3; i++) {
    recip[i] = fp_recip(v[i].w_clip);
    if (v[i].snapped) {
      t[i] = static_cast<int>((recip[i] >> 23) & 0xff) - 127 + r.shift[i];
    } else {
      t[i] = v[i].scale_exp - 96 + r.shift[i];
    }
  }
  const int g = std::max({t[0], t[1], t[2]});
  for (int i = 0; i < 3; i++) {
    const int power = t[i] - g;
    if (!v[i].snapped) {
      r.bary[i] = (power < -126) ? 0u : static_cast<uint32_t>(power + 127) << 23;
    } else {
      const int field = power + 127;
      const int e = (recip[i] >> 23) & 0xff;
      r.bary[i] = (e == 0 || field < 1) ? 0u : ((recip[i] & 0x807fffffu) | (static_cast<uint32_t>(field) << 23));
    }
  }

  // Depth plane
  uint32_t zeta[3];
  int kappa[3];
  for (int i = 0; i < 3; i++) {
    if (v[i].snapped) {
      zeta[i] = fp_mul(v[i].z, recip[i]);
      kappa[i] = 0;
    } else {
      zeta[i] = v[i].z;
      kappa[i] = v[i].scale_exp - 96;
    }
  }
  int anchor = -1;
  for (int i = 2; i >= 0; i--) {
    if (v[i].snapped) anchor = i;
  }
  if (anchor >= 0) {
    r.x_ref = v[anchor].x;
    r.y_ref = v[anchor].y;
  } else {
    r.x_ref = 128 * static_cast<int64_t>(width);
    r.y_ref = 128 * static_cast<int64_t>(height);
  }
  const uint32_t rdet = fp_recip(to_float(r.det));
  uint32_t ta[3], tb[3], te[3];
  for (int i = 0; i < 3; i++) {
    const uint32_t ga = fp_mul(to_float(r.exact_a[i]), rdet);
    const uint32_t gb = fp_mul(to_float(r.exact_b[i]), rdet);
    const wide_t e = r.exact_a[i] * r.x_ref + r.exact_b[i] * r.y_ref + r.exact_c[i];
    const uint32_t ge = fp_mul(to_float(e), rdet);
    ta[i] = fp_mul(zeta[i], scale_by(ga, kappa[i]));
    tb[i] = fp_mul(zeta[i], scale_by(gb, kappa[i]));
    te[i] = fp_mul(zeta[i], scale_by(ge, kappa[i]));
  }
  r.dzdx = fp_add(fp_add(ta[0], ta[1]), ta[2]);
  r.dzdy = fp_add(fp_add(tb[0], tb[1]), tb[2]);
  r.z_ref = (anchor >= 0) ? zeta[anchor] : fp_add(fp_add(te[0], te[1]), te[2]);

  r.clamp = 1;
  for (int i = 0; i < 3; i++) {
    if (!fp_less_equal(0, v[i].z) || !fp_less_equal(v[i].z, v[i].w_clip)) r.clamp = 0;
  }
  return r;
}

}  // namespace homog
