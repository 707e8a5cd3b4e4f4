// Reference model of triangle setup and binning, written from the setup specification

#include "geometry_model.h"

#include <cmath>
#include <cstring>

namespace geometry {

namespace {

float flush(float f) {
  if (std::fpclassify(f) == FP_SUBNORMAL) return std::signbit(f) ? -0.0f : 0.0f;
  return f;
}

int64_t floor_div(int64_t n, int64_t d) {
  int64_t q = n / d;
  if ((n % d != 0) && ((n < 0) != (d < 0))) q -= 1;
  return q;
}

int64_t ceil_div(int64_t n, int64_t d) { return -floor_div(-n, d); }

// IEEE a <= b without flushing, -0 equal to +0
bool fp_less_equal(uint32_t a, uint32_t b) {
  float fa;
  float fb;
  std::memcpy(&fa, &a, 4);
  std::memcpy(&fb, &b, 4);
  return fa <= fb;
}

}  // namespace

uint32_t float_bits(float f) {
  uint32_t u;
  std::memcpy(&u, &f, 4);
  return u;
}

float bits_float(uint32_t u) {
  float f;
  std::memcpy(&f, &u, 4);
  return f;
}

uint32_t fp_mul(uint32_t a, uint32_t b) {
  volatile float product = flush(bits_float(a)) * flush(bits_float(b));
  return float_bits(flush(product));
}

uint32_t fp_add(uint32_t a, uint32_t b) {
  volatile float sum = flush(bits_float(a)) + flush(bits_float(b));
  return float_bits(flush(sum));
}

uint32_t fp_sub(uint32_t a, uint32_t b) { return fp_add(a, b ^ 0x80000000u); }

uint32_t fp_recip(uint32_t a) {
  volatile float quotient = 1.0f / flush(bits_float(a));
  return float_bits(flush(quotient));
}

uint32_t fp_from_int(int64_t value) {
  volatile float f = static_cast<float>(value);
  return float_bits(f);
}

int64_t determinant(const Vertex v[3]) {
  return (v[1].x - v[0].x) * (v[2].y - v[0].y) - (v[2].x - v[0].x) * (v[1].y - v[0].y);
}

Setup setup(const Vertex v[3], const Area &area) {
  Setup s;
  const int64_t det = determinant(v);

  // Edges, normalized to a positive interior
  for (int i = 0; i < 3; i++) {
    const int j = (i + 1) % 3;
    const int k = (i + 2) % 3;
    wide_t a = v[j].y - v[k].y;
    wide_t b = v[k].x - v[j].x;
    wide_t c = static_cast<wide_t>(v[j].x) * v[k].y - static_cast<wide_t>(v[k].x) * v[j].y;
    if (det < 0) {
      a = -a;
      b = -b;
      c = -c;
    }
    s.edge[i].a = static_cast<int64_t>(a);
    s.edge[i].b = static_cast<int64_t>(b);
    s.edge[i].c = static_cast<int64_t>(c);
    s.edge[i].tie = (a > 0) || (a == 0 && b > 0);
  }

  // Box
  const int64_t margin = area.msaa4 ? 96 : 0;
  int64_t min_x = v[0].x, max_x = v[0].x, min_y = v[0].y, max_y = v[0].y;
  for (int i = 1; i < 3; i++) {
    if (v[i].x < min_x) min_x = v[i].x;
    if (v[i].x > max_x) max_x = v[i].x;
    if (v[i].y < min_y) min_y = v[i].y;
    if (v[i].y > max_y) max_y = v[i].y;
  }
  int64_t x0 = ceil_div(min_x - 128 - margin, 256);
  int64_t x1 = floor_div(max_x - 128 + margin, 256);
  int64_t y0 = ceil_div(min_y - 128 - margin, 256);
  int64_t y1 = floor_div(max_y - 128 + margin, 256);
  if (x0 < 0) x0 = 0;
  if (y0 < 0) y0 = 0;
  if (x1 > area.width - 1) x1 = area.width - 1;
  if (y1 > area.height - 1) y1 = area.height - 1;
  if (x0 > x1 || y0 > y1) {
    s.box = Box();
  } else {
    s.box.x0 = static_cast<int>(x0);
    s.box.y0 = static_cast<int>(y0);
    s.box.x1 = static_cast<int>(x1);
    s.box.y1 = static_cast<int>(y1);
  }

  // Depth plane in the specified order
  uint32_t r[3];
  uint32_t d[3];
  for (int i = 0; i < 3; i++) {
    r[i] = fp_recip(v[i].w);
    d[i] = fp_mul(v[i].z, r[i]);
  }
  const uint32_t dd1 = fp_sub(d[1], d[0]);
  const uint32_t dd2 = fp_sub(d[2], d[0]);
  const uint32_t ex1 = fp_from_int(v[1].x - v[0].x);
  const uint32_t ey1 = fp_from_int(v[1].y - v[0].y);
  const uint32_t ex2 = fp_from_int(v[2].x - v[0].x);
  const uint32_t ey2 = fp_from_int(v[2].y - v[0].y);
  const uint32_t rdet = fp_recip(fp_from_int(det));
  const uint32_t p1 = fp_mul(dd1, ey2);
  const uint32_t p2 = fp_mul(dd2, ey1);
  const uint32_t p3 = fp_mul(dd2, ex1);
  const uint32_t p4 = fp_mul(dd1, ex2);
  const uint32_t q1 = fp_sub(p1, p2);
  const uint32_t q2 = fp_sub(p3, p4);
  s.dzdx = fp_mul(q1, rdet);
  s.dzdy = fp_mul(q2, rdet);
  s.z_ref = d[0];
  for (int i = 0; i < 3; i++) s.bary[i] = r[i];

  s.clamp = 1;
  for (int i = 0; i < 3; i++) {
    if (!fp_less_equal(0, v[i].z) || !fp_less_equal(v[i].z, v[i].w)) s.clamp = 0;
  }
  return s;
}

int sample_count(const Area &area) { return area.msaa4 ? 4 : 1; }

void sample_position(const Area &area, int px, int py, int s, int64_t &sx, int64_t &sy) {
  static const int offset_x[4] = {-32, 96, -96, 32};
  static const int offset_y[4] = {-96, -32, 32, 96};
  sx = 256 * static_cast<int64_t>(px) + 128;
  sy = 256 * static_cast<int64_t>(py) + 128;
  if (area.msaa4) {
    sx += offset_x[s];
    sy += offset_y[s];
  }
}

bool inside(const Edge edge[3], int64_t sx, int64_t sy) {
  for (int i = 0; i < 3; i++) {
    const wide_t e = static_cast<wide_t>(edge[i].a) * sx + static_cast<wide_t>(edge[i].b) * sy +
                     edge[i].c;
    if (e < 0 || (e == 0 && !edge[i].tie)) return false;
  }
  return true;
}

bool bin_listed(const Edge edge[3], int bx, int by, int msaa4) {
  const int64_t margin = msaa4 ? 96 : 0;
  const int64_t x_min = 256 * 32 * static_cast<int64_t>(bx) + 128 - margin;
  const int64_t x_max = 256 * (32 * static_cast<int64_t>(bx) + 31) + 128 + margin;
  const int64_t y_min = 256 * 32 * static_cast<int64_t>(by) + 128 - margin;
  const int64_t y_max = 256 * (32 * static_cast<int64_t>(by) + 31) + 128 + margin;
  for (int i = 0; i < 3; i++) {
    const int64_t x = edge[i].a > 0 ? x_max : x_min;
    const int64_t y = edge[i].b > 0 ? y_max : y_min;
    const wide_t e =
        static_cast<wide_t>(edge[i].a) * x + static_cast<wide_t>(edge[i].b) * y + edge[i].c;
    if (e < 0 || (e == 0 && !edge[i].tie)) return false;
  }
  return true;
}

std::vector<Beat> bin(const Edge edge[3], const Box &box, int msaa4) {
  std::vector<Beat> beats;
  if (!box.empty()) {
    const int bx_lo = box.x0 / 32, bx_hi = box.x1 / 32;
    const int by_lo = box.y0 / 32, by_hi = box.y1 / 32;
    for (int by = by_lo; by <= by_hi; by += 2) {
      for (int bx = bx_lo; bx <= bx_hi; bx += 2) {
        Beat beat;
        bool any = false;
        for (int k = 0; k < 4; k++) {
          const int x = bx + (k & 1);
          const int y = by + (k >> 1);
          if (x > bx_hi || y > by_hi) continue;
          if (bin_listed(edge, x, y, msaa4)) {
            beat.valid[k] = 1;
            beat.bx[k] = x;
            beat.by[k] = y;
            any = true;
          }
        }
        if (any) beats.push_back(beat);
      }
    }
  }
  if (beats.empty()) beats.push_back(Beat());
  beats.front().first = 1;
  beats.back().last = 1;
  return beats;
}

}  // namespace geometry
