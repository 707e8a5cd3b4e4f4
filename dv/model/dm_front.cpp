// Primitive assembly, setup and binning
#include <algorithm>
#include <cmath>
#include <stdexcept>

#include "dm_fp32.h"
#include "dm_stages.h"

namespace dm {

const int kSampleOffsetX[4] = {-32, 96, -96, 32};
const int kSampleOffsetY[4] = {-96, -32, 32, 96};

constexpr int64_t kGuardBandMin = -2097152;
constexpr int64_t kGuardBandMax = 2097151;

PixelBox pixel_box(const int32_t vx[3], const int32_t vy[3], bool msaa4) {
  const int64_t m = msaa4 ? 96 : 0;
  const int64_t min_x = std::min({vx[0], vx[1], vx[2]});
  const int64_t max_x = std::max({vx[0], vx[1], vx[2]});
  const int64_t min_y = std::min({vy[0], vy[1], vy[2]});
  const int64_t max_y = std::max({vy[0], vy[1], vy[2]});
  PixelBox box;
  box.x0 = ceil_div(min_x - 128 - m, 256);
  box.x1 = floor_div(max_x - 128 + m, 256);
  box.y0 = ceil_div(min_y - 128 - m, 256);
  box.y1 = floor_div(max_y - 128 + m, 256);
  return box;
}

PixelBox intersect(const PixelBox& box, int64_t x0, int64_t y0, int64_t x1, int64_t y1) {
  PixelBox out;
  out.x0 = std::max(box.x0, x0);
  out.y0 = std::max(box.y0, y0);
  out.x1 = std::min(box.x1, x1);
  out.y1 = std::min(box.y1, y1);
  return out;
}

// Vertex transform
static uint32_t bits(float value) { return fp::from_float(value); }

static bool snap_coordinate(uint32_t value, int32_t* snapped) {
  if (!fp::is_finite(value)) return false;
  // Multiplying by 256 is exact, and nearbyint rounds halfway cases to even
  const double scaled = std::nearbyint(double(fp::to_float(value)) * 256.0);
  if (scaled < double(kGuardBandMin) || scaled > double(kGuardBandMax)) return false;
  *snapped = int32_t(scaled);
  return true;
}

static int log2_floor(uint32_t v) { return int((v >> 23) & 0xFF) - 127; }

// RNE(v * 2^shift) for a finite v whose scaled magnitude is below 2^40
static int64_t scaled_rne(uint32_t v, int shift) {
  if (fp::is_zero_or_subnormal(v)) return 0;
  const int64_t m = (v & 0x7FFFFFu) | 0x800000u;
  const int e = int((v >> 23) & 0xFF) - 150 + shift;
  int64_t magnitude;
  if (e >= 0) {
    magnitude = m << e;
  } else if (-e >= 26) {
    magnitude = 0;
  } else {
    const int right = -e;
    magnitude = m >> right;
    const int64_t rest = m & ((int64_t(1) << right) - 1);
    const int64_t half = int64_t(1) << (right - 1);
    if (rest > half || (rest == half && (magnitude & 1))) magnitude++;
  }
  return (v & fp::kSign) ? -magnitude : magnitude;
}

TransformedVertex transform_vertex(const Vertex& vertex, const FeState& fe) {
  TransformedVertex out;
  out.clip = vertex;
  const uint32_t x = bits(vertex.x);
  const uint32_t y = bits(vertex.y);
  const uint32_t z = bits(vertex.z);
  const uint32_t w = bits(vertex.w);
  out.finite = fp::is_finite(x) && fp::is_finite(y) && fp::is_finite(z) && fp::is_finite(w);

  const uint32_t rw = fp::recip(w);
  const uint32_t xs = fp::add(fp::mul(fp::mul(x, rw), fe.vp_x_scale), fe.vp_x_offset);
  const uint32_t ys = fp::add(fp::mul(fp::mul(y, rw), fe.vp_y_scale), fe.vp_y_offset);

  const bool w_positive = fp::greater(w, 0);
  int32_t sx = 0;
  int32_t sy = 0;
  const bool in_band = snap_coordinate(xs, &sx) && snap_coordinate(ys, &sy);
  out.snapped = out.finite && w_positive && in_band;

  out.xh = fp::add(fp::mul(x, fe.vp_x_scale), fp::mul(w, fe.vp_x_offset));
  out.yh = fp::add(fp::mul(y, fe.vp_y_scale), fp::mul(w, fe.vp_y_offset));

  if (out.snapped) {
    out.X = sx;
    out.Y = sy;
    out.W = 1;
    out.k = 0;
    return out;
  }

  // Homogeneous triple, scaled so that its largest component lies in [2^39, 2^40)
  const uint32_t w_flushed = fp::flush(w);
  out.X = out.Y = out.W = 0;
  out.k = 0;
  if (!fp::is_finite(out.xh) || !fp::is_finite(out.yh) || !fp::is_finite(w_flushed)) return out;
  int largest = -1000;
  if (!fp::is_zero_or_subnormal(out.xh)) largest = std::max(largest, log2_floor(out.xh) + 8);
  if (!fp::is_zero_or_subnormal(out.yh)) largest = std::max(largest, log2_floor(out.yh) + 8);
  if (!fp::is_zero_or_subnormal(w_flushed)) largest = std::max(largest, log2_floor(w_flushed));
  if (largest == -1000) return out;
  out.k = std::min(39 - largest, 159);
  out.X = scaled_rne(out.xh, 8 + out.k);
  out.Y = scaled_rne(out.yh, 8 + out.k);
  out.W = scaled_rne(w_flushed, out.k);
  return out;
}

// Triangle rules
static bool beyond_plane(const Vertex& v, unsigned plane) {
  const uint32_t x = bits(v.x);
  const uint32_t y = bits(v.y);
  const uint32_t z = bits(v.z);
  const uint32_t w = bits(v.w);
  switch (plane) {
    case 0: return fp::greater(x, w);
    case 1: return fp::less(x, w ^ fp::kSign);
    case 2: return fp::greater(y, w);
    case 3: return fp::less(y, w ^ fp::kSign);
    case 4: return fp::less(z, 0);
    default: return fp::greater(z, w);
  }
}

AssembledTriangle classify_triangle(const TransformedVertex& v0, const TransformedVertex& v1,
                                    const TransformedVertex& v2, const FeState& fe) {
  AssembledTriangle tri;
  tri.v[0] = v0;
  tri.v[1] = v1;
  tri.v[2] = v2;

  if (!v0.finite || !v1.finite || !v2.finite) {
    tri.fate = TriangleFate::kNan;
    return tri;
  }
  for (unsigned plane = 0; plane < 6; plane++) {
    if (beyond_plane(v0.clip, plane) && beyond_plane(v1.clip, plane) &&
        beyond_plane(v2.clip, plane)) {
      tri.fate = TriangleFate::kFrustum;
      return tri;
    }
  }
  tri.homogeneous = !v0.snapped || !v1.snapped || !v2.snapped;
  if (tri.homogeneous) {
    for (const TransformedVertex* v : {&v0, &v1, &v2}) {
      if (!v->snapped && (!fp::is_finite(v->xh) || !fp::is_finite(v->yh))) {
        tri.fate = TriangleFate::kNan;
        return tri;
      }
    }
    const bool in_front = fp::greater(bits(v0.clip.w), 0) || fp::greater(bits(v1.clip.w), 0) ||
                          fp::greater(bits(v2.clip.w), 0);
    if (!in_front) {
      tri.fate = TriangleFate::kFrustum;
      return tri;
    }
  }

  // Exact determinant of the three triples (rows X, Y, W)
  const __int128 X0 = v0.X, Y0 = v0.Y, W0 = v0.W;
  const __int128 X1 = v1.X, Y1 = v1.Y, W1 = v1.W;
  const __int128 X2 = v2.X, Y2 = v2.Y, W2 = v2.W;
  tri.det = X0 * (Y1 * W2 - Y2 * W1) + X1 * (Y2 * W0 - Y0 * W2) + X2 * (Y0 * W1 - Y1 * W0);
  if (tri.det == 0) {
    tri.fate = TriangleFate::kZeroArea;
    return tri;
  }
  tri.front_facing = (tri.det > 0) == (fe.front_face == FRONT_CW);
  const bool culled = (fe.cull_mode == CULL_BACK && !tri.front_facing) ||
                      (fe.cull_mode == CULL_FRONT && tri.front_facing);
  tri.fate = culled ? TriangleFate::kCulled : TriangleFate::kSetup;
  return tri;
}

// Topologies with restart; returns vertex positions within the draw
std::vector<std::array<size_t, 3>> assemble(const DrawCmd& draw,
                                            const std::vector<Vertex>& vertices) {
  std::vector<std::array<size_t, 3>> triangles;
  std::vector<size_t> primitive;  // positions of v0, v1, ... of the current primitive
  for (size_t k = 0; k < vertices.size(); k++) {
    if (draw.restart_enable && vertices[k].index == draw.restart_index) {
      primitive.clear();
      continue;
    }
    primitive.push_back(k);
    const size_t n = primitive.size();
    switch (draw.topology) {
      case TOPO_TRI_LIST:
        if (n % 3 == 0) triangles.push_back({primitive[n - 3], primitive[n - 2], primitive[n - 1]});
        break;
      case TOPO_TRI_STRIP:
        if (n >= 3) {
          const size_t i = n - 3;
          if (i % 2 == 0) {
            triangles.push_back({primitive[i], primitive[i + 1], primitive[i + 2]});
          } else {
            triangles.push_back({primitive[i + 1], primitive[i], primitive[i + 2]});
          }
        }
        break;
      case TOPO_TRI_FAN:
        if (n >= 3) triangles.push_back({primitive[0], primitive[n - 2], primitive[n - 1]});
        break;
      default:
        break;
    }
  }
  return triangles;
}

// Setup: edges, box, depth plane and record
TriangleGeometry geometry_from_record(const ScreenRecord& record) {
  TriangleGeometry g;
  for (unsigned i = 0; i < 3; i++) {
    g.x[i] = record.vx[i];
    g.y[i] = record.vy[i];
    g.bary_scale[i] = record.bary_scale[i];
    g.index[i] = record.index[i];
  }
  g.det_positive = record.det_positive;
  g.front_facing = record.front_facing;
  g.z_ref = record.z_ref;
  g.dzdx = record.dzdx;
  g.dzdy = record.dzdy;
  g.x_ref = record.vx[0];
  g.y_ref = record.vy[0];
  g.clamp = record.clamp;
  for (unsigned i = 0; i < 3; i++) {
    const unsigned j = (i + 1) % 3;
    const unsigned k = (i + 2) % 3;
    int64_t a = int64_t(g.y[j]) - g.y[k];
    int64_t b = int64_t(g.x[k]) - g.x[j];
    int64_t c = int64_t(g.x[j]) * g.y[k] - int64_t(g.x[k]) * g.y[j];
    if (!g.det_positive) {
      a = -a;
      b = -b;
      c = -c;
    }
    g.a[i] = a;
    g.b[i] = b;
    g.c[i] = c;
    g.tie[i] = a > 0 || (a == 0 && b > 0);
  }
  return g;
}

TriangleGeometry geometry_from_homog(const HomogRecord& record) {
  TriangleGeometry g;
  g.homogeneous = true;
  for (unsigned i = 0; i < 3; i++) {
    g.a[i] = record.edges[i].a;
    g.b[i] = record.edges[i].b;
    g.c[i] = record.edges[i].c;
    g.tie[i] = record.edges[i].tie;
    g.bary_scale[i] = record.bary_scale[i];
    g.index[i] = record.index[i];
  }
  g.det_positive = record.det_positive;
  g.front_facing = record.front_facing;
  g.z_ref = record.z_ref;
  g.dzdx = record.dzdx;
  g.dzdy = record.dzdy;
  g.x_ref = record.x_ref;
  g.y_ref = record.y_ref;
  g.clamp = record.clamp;
  return g;
}

// IEEE compares without flushing
static bool clamp_bit(const AssembledTriangle& tri) {
  for (unsigned i = 0; i < 3; i++) {
    const float z = tri.v[i].clip.z;
    const float w = tri.v[i].clip.w;
    if (!(0.0f <= z && z <= w)) return false;
  }
  return true;
}

static __int128 magnitude(__int128 v) { return v < 0 ? -v : v; }

static SetupTriangle setup_homogeneous(const AssembledTriangle& tri, uint32_t width,
                                       uint32_t height) {
  SetupTriangle out;
  out.record.kind = REC_HOMOGENEOUS;
  HomogRecord& r = out.record.homog;
  for (unsigned i = 0; i < 3; i++) r.index[i] = tri.v[i].clip.index;
  r.det_positive = tri.det > 0;
  r.front_facing = tri.front_facing;

  // Exact edges as cross products of the triples, then normalized and reduced per edge
  __int128 a[3], b[3], c[3];
  int shift[3];
  for (unsigned i = 0; i < 3; i++) {
    const TransformedVertex& vj = tri.v[(i + 1) % 3];
    const TransformedVertex& vk = tri.v[(i + 2) % 3];
    a[i] = __int128(vj.Y) * vk.W - __int128(vk.Y) * vj.W;
    b[i] = __int128(vk.X) * vj.W - __int128(vj.X) * vk.W;
    c[i] = __int128(vj.X) * vk.Y - __int128(vk.X) * vj.Y;
    const int sign = tri.det < 0 ? -1 : 1;
    const __int128 na = sign * a[i];
    const __int128 nb = sign * b[i];
    const __int128 nc = sign * c[i];
    int s = 0;
    while (magnitude(na) >= (__int128(1) << (31 + s)) || magnitude(nb) >= (__int128(1) << (31 + s)) ||
           magnitude(nc) >= (__int128(1) << (55 + s))) {
      s++;
    }
    shift[i] = s;
    // Division by a power of two truncates toward zero
    const __int128 unit = __int128(1) << s;
    HomogEdge& e = r.edges[i];
    e.a = int64_t(na / unit);
    e.b = int64_t(nb / unit);
    e.c = int64_t(nc / unit);
    e.tie = e.a > 0 || (e.a == 0 && e.b > 0);
  }

  // Perspective weights with one common power of two
  uint32_t rw[3];
  int t[3];
  for (unsigned i = 0; i < 3; i++) {
    const TransformedVertex& v = tri.v[i];
    rw[i] = fp::recip(bits(v.clip.w));
    t[i] = v.snapped ? int((rw[i] >> 23) & 0xFF) - 127 + shift[i] : v.k + shift[i];
  }
  const int g = std::max({t[0], t[1], t[2]});
  for (unsigned i = 0; i < 3; i++) {
    if (!tri.v[i].snapped) {
      const int e = t[i] - g;
      r.bary_scale[i] = e < -126 ? 0 : uint32_t(e + 127) << 23;
    } else {
      const int e = int((rw[i] >> 23) & 0xFF) + shift[i] - g;
      r.bary_scale[i] = (rw[i] == 0 || e < 1) ? 0 : (rw[i] & ~0x7F800000u) | (uint32_t(e) << 23);
    }
  }

  // Depth plane: c_i z_i = zeta_i 2^kappa_i
  uint32_t zeta[3];
  int kappa[3];
  int anchor = -1;
  for (unsigned i = 0; i < 3; i++) {
    const TransformedVertex& v = tri.v[i];
    if (v.snapped) {
      zeta[i] = fp::mul(bits(v.clip.z), rw[i]);
      kappa[i] = 0;
      if (anchor < 0) anchor = int(i);
    } else {
      zeta[i] = bits(v.clip.z);
      kappa[i] = v.k;
    }
  }
  const uint32_t rdet = fp::recip(fp::from_int(tri.det));
  uint32_t ta[3], tb[3];
  for (unsigned i = 0; i < 3; i++) {
    const uint32_t ha = fp::ldexp(fp::mul(fp::from_int(a[i]), rdet), kappa[i]);
    const uint32_t hb = fp::ldexp(fp::mul(fp::from_int(b[i]), rdet), kappa[i]);
    ta[i] = fp::mul(zeta[i], ha);
    tb[i] = fp::mul(zeta[i], hb);
  }
  r.dzdx = fp::add(fp::add(ta[0], ta[1]), ta[2]);
  r.dzdy = fp::add(fp::add(tb[0], tb[1]), tb[2]);
  if (anchor >= 0) {
    r.x_ref = int32_t(tri.v[anchor].X);
    r.y_ref = int32_t(tri.v[anchor].Y);
    r.z_ref = zeta[anchor];
  } else {
    r.x_ref = int32_t(128 * width);
    r.y_ref = int32_t(128 * height);
    uint32_t te[3];
    for (unsigned i = 0; i < 3; i++) {
      const __int128 edge_at_ref = a[i] * r.x_ref + b[i] * r.y_ref + c[i];
      const uint32_t he = fp::ldexp(fp::mul(fp::from_int(edge_at_ref), rdet), kappa[i]);
      te[i] = fp::mul(zeta[i], he);
    }
    r.z_ref = fp::add(fp::add(te[0], te[1]), te[2]);
  }
  r.clamp = clamp_bit(tri);

  // The box is the whole render area
  if (width == 0 || height == 0) {
    out.box = PixelBox();
  } else {
    out.box.x0 = 0;
    out.box.y0 = 0;
    out.box.x1 = int64_t(width) - 1;
    out.box.y1 = int64_t(height) - 1;
  }
  r.x0 = uint32_t(out.box.x0) & 0x1FFF;
  r.y0 = uint32_t(out.box.y0) & 0x1FFF;
  r.x1 = uint32_t(out.box.x1) & 0x1FFF;
  r.y1 = uint32_t(out.box.y1) & 0x1FFF;
  out.geometry = geometry_from_homog(r);
  return out;
}

SetupTriangle setup_triangle(const AssembledTriangle& tri, uint32_t width, uint32_t height,
                             bool msaa4) {
  if (tri.homogeneous) return setup_homogeneous(tri, width, height);
  SetupTriangle out;
  out.record.kind = REC_SCREEN;
  ScreenRecord& r = out.record.screen;
  for (unsigned i = 0; i < 3; i++) {
    r.vx[i] = int32_t(tri.v[i].X);
    r.vy[i] = int32_t(tri.v[i].Y);
    r.index[i] = tri.v[i].clip.index;
  }
  r.det_positive = tri.det > 0;
  r.front_facing = tri.front_facing;
  r.kind = REC_SCREEN;

  // Depth plane, one FP32 operation per step
  uint32_t rw[3];
  uint32_t d[3];
  for (unsigned i = 0; i < 3; i++) {
    rw[i] = fp::recip(bits(tri.v[i].clip.w));
    d[i] = fp::mul(bits(tri.v[i].clip.z), rw[i]);
  }
  const uint32_t dd1 = fp::sub(d[1], d[0]);
  const uint32_t dd2 = fp::sub(d[2], d[0]);
  const uint32_t ex1 = fp::from_int(int64_t(r.vx[1]) - r.vx[0]);
  const uint32_t ey1 = fp::from_int(int64_t(r.vy[1]) - r.vy[0]);
  const uint32_t ex2 = fp::from_int(int64_t(r.vx[2]) - r.vx[0]);
  const uint32_t ey2 = fp::from_int(int64_t(r.vy[2]) - r.vy[0]);
  const uint32_t rdet = fp::recip(fp::from_int(tri.det));
  const uint32_t p1 = fp::mul(dd1, ey2);
  const uint32_t p2 = fp::mul(dd2, ey1);
  const uint32_t p3 = fp::mul(dd2, ex1);
  const uint32_t p4 = fp::mul(dd1, ex2);
  const uint32_t q1 = fp::sub(p1, p2);
  const uint32_t q2 = fp::sub(p3, p4);
  r.z_ref = d[0];
  r.dzdx = fp::mul(q1, rdet);
  r.dzdy = fp::mul(q2, rdet);
  for (unsigned i = 0; i < 3; i++) r.bary_scale[i] = rw[i];

  r.clamp = clamp_bit(tri);

  out.geometry = geometry_from_record(r);
  PixelBox box = intersect(pixel_box(r.vx, r.vy, msaa4), 0, 0, int64_t(width) - 1,
                           int64_t(height) - 1);
  if (box.empty()) box = PixelBox();
  out.box = box;
  return out;
}

// Binner
bool bin_listed(const TriangleGeometry& g, uint32_t bx, uint32_t by, bool msaa4) {
  const int64_t m = msaa4 ? 96 : 0;
  const int64_t x_high = 256 * (32 * int64_t(bx) + 31) + 128 + m;
  const int64_t x_low = 256 * 32 * int64_t(bx) + 128 - m;
  const int64_t y_high = 256 * (32 * int64_t(by) + 31) + 128 + m;
  const int64_t y_low = 256 * 32 * int64_t(by) + 128 - m;
  for (unsigned i = 0; i < 3; i++) {
    const int64_t x = g.a[i] > 0 ? x_high : x_low;
    const int64_t y = g.b[i] > 0 ? y_high : y_low;
    const int64_t e = g.edge(i, x, y);
    if (e < 0 || (e == 0 && !g.tie[i])) return false;
  }
  return true;
}

std::vector<BinBeat> bin_triangle(const SetupTriangle& tri, bool msaa4) {
  std::vector<BinBeat> beats;
  if (tri.box.empty()) return beats;
  const uint32_t bx_lo = uint32_t(tri.box.x0 / 32);
  const uint32_t by_lo = uint32_t(tri.box.y0 / 32);
  const uint32_t bx_hi = uint32_t(tri.box.x1 / 32);
  const uint32_t by_hi = uint32_t(tri.box.y1 / 32);
  for (uint32_t by = by_lo; by <= by_hi; by += 2) {
    for (uint32_t bx = bx_lo; bx <= bx_hi; bx += 2) {
      BinBeat beat;
      bool any = false;
      for (unsigned slot = 0; slot < 4; slot++) {
        const uint32_t hx = bx + (slot & 1);
        const uint32_t hy = by + (slot >> 1);
        if (hx > bx_hi || hy > by_hi) continue;
        if (bin_listed(tri.geometry, hx, hy, msaa4)) {
          beat[slot] = {true, hx, hy};
          any = true;
        }
      }
      if (any) beats.push_back(beat);
    }
  }
  return beats;
}

// Bin grid and header order
BinGrid bin_grid(const PassState& pass) {
  BinGrid grid;
  grid.bins_x = (pass.width + 31) / 32;
  grid.bins_y = (pass.height + 31) / 32;
  const uint64_t bins = uint64_t(grid.bins_x) * grid.bins_y;
  grid.header_bytes = uint32_t((bins * 8 + 63) / 64 * 64);
  grid.order.reserve(bins);
  switch (pass.tile_order) {
    case ORDER_SERPENTINE:
      for (uint32_t by = 0; by < grid.bins_y; by++) {
        for (uint32_t n = 0; n < grid.bins_x; n++) {
          grid.order.push_back({(by & 1) ? grid.bins_x - 1 - n : n, by});
        }
      }
      break;
    case ORDER_MORTON: {
      const uint32_t super_x = (grid.bins_x + 3) / 4;
      const uint32_t super_y = (grid.bins_y + 3) / 4;
      for (uint32_t sy = 0; sy < super_y; sy++) {
        for (uint32_t sx = 0; sx < super_x; sx++) {
          for (uint32_t k = 0; k < 16; k++) {
            const uint32_t bx = 4 * sx + 2 * ((k >> 2) & 1) + (k & 1);
            const uint32_t by = 4 * sy + 2 * ((k >> 3) & 1) + ((k >> 1) & 1);
            if (bx < grid.bins_x && by < grid.bins_y) grid.order.push_back({bx, by});
          }
        }
      }
      break;
    }
    default:
      for (uint32_t by = 0; by < grid.bins_y; by++) {
        for (uint32_t bx = 0; bx < grid.bins_x; bx++) grid.order.push_back({bx, by});
      }
      break;
  }
  return grid;
}

}  // namespace dm
