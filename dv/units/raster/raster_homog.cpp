// Homogeneous-path primitives for the raster test: clip-space triangles through the assembly and
// setup models, with a double-precision clip-then-rasterize check of the exact coverage

#include <svdpi.h>

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "homog_model.h"

namespace {

std::mt19937_64 rng(1);
long clip_samples = 0;
long clip_skipped = 0;
long clip_inside = 0;
long clip_errors = 0;
long negation_checked = 0;
long negation_errors = 0;

double uniform(double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); }

uint32_t bits(double value) { return geometry::float_bits(static_cast<float>(value)); }

struct Clip {
  double x, y, z, w;
};

struct Frame {
  int tx, ty, tw, th, width, height, msaa4;
};

const int kSampleX[4] = {-32, 96, -96, 32};
const int kSampleY[4] = {-96, -32, 32, 96};

// Clip vertex that lands on pixel (px, py) at depth w
Clip at_pixel(const Frame &f, double px, double py, double w) {
  Clip c;
  c.x = (px / (f.width / 2.0) - 1.0) * w;
  c.y = (1.0 - py / (f.height / 2.0)) * w;
  c.z = 0.5 * w;
  c.w = w;
  return c;
}

bool inside_exact(const homog::Result &r, int64_t sx, int64_t sy) {
  for (int i = 0; i < 3; i++) {
    const __int128 e = static_cast<__int128>(r.edge[i].a) * sx +
                       static_cast<__int128>(r.edge[i].b) * sy + r.edge[i].c;
    if (e < 0 || (e == 0 && !r.edge[i].tie)) return false;
  }
  return true;
}

// Clip the triangle against w > 0, project it, and compare every sample of the tile that lies
// clearly inside or outside the polygon with the exact coverage
void clip_check(const Frame &f, const Clip c[3], const homog::Result &r) {
  struct H {
    double x, y, w;
  };
  const double sx = f.width / 2.0, sy = -f.height / 2.0, ox = f.width / 2.0, oy = f.height / 2.0;
  std::vector<H> poly;
  double scale = 0.0;
  for (int i = 0; i < 3; i++) scale = std::max(scale, std::fabs(c[i].w));
  const double eps = 1e-9 * scale;
  for (int i = 0; i < 3; i++) {
    const H p{c[i].x * sx + c[i].w * ox, c[i].y * sy + c[i].w * oy, c[i].w};
    const int j = (i + 1) % 3;
    const H q{c[j].x * sx + c[j].w * ox, c[j].y * sy + c[j].w * oy, c[j].w};
    const bool p_in = p.w > eps, q_in = q.w > eps;
    if (p_in) poly.push_back(p);
    if (p_in != q_in) {
      const double t = (eps - p.w) / (q.w - p.w);
      poly.push_back(H{p.x + t * (q.x - p.x), p.y + t * (q.y - p.y), eps});
    }
  }
  if (poly.size() < 3) return;
  std::vector<double> px, py;
  for (const H &h : poly) {
    px.push_back(h.x / h.w);
    py.push_back(h.y / h.w);
  }
  const size_t n = px.size();
  double area = 0.0;
  for (size_t i = 0; i < n; i++) area += px[i] * py[(i + 1) % n] - px[(i + 1) % n] * py[i];
  const double orient = area > 0 ? 1.0 : -1.0;
  const double tol = 1.0 / 64.0;

  const int x0 = f.tx * f.tw, y0 = f.ty * f.th;
  for (int y = y0; y < y0 + f.th && y < f.height; y++) {
    for (int x = x0; x < x0 + f.tw && x < f.width; x++) {
      for (int s = 0; s < (f.msaa4 ? 4 : 1); s++) {
        const int64_t ex = 256 * int64_t(x) + 128 + (f.msaa4 ? kSampleX[s] : 0);
        const int64_t ey = 256 * int64_t(y) + 128 + (f.msaa4 ? kSampleY[s] : 0);
        const double qx = ex / 256.0, qy = ey / 256.0;
        double nearest = 1e300;
        for (size_t i = 0; i < n; i++) {
          const size_t j = (i + 1) % n;
          const double dx = px[j] - px[i], dy = py[j] - py[i];
          const double len = std::hypot(dx, dy);
          if (len == 0.0) continue;
          const double d = orient * (dx * (qy - py[i]) - dy * (qx - px[i])) / len;
          nearest = std::min(nearest, d);
        }
        if (std::fabs(nearest) < tol) {
          clip_skipped++;
          continue;
        }
        clip_samples++;
        const bool expect = nearest > 0;
        clip_inside += expect;
        if (inside_exact(r, ex, ey) != expect) {
          if (clip_errors < 10) {
            std::printf("ERROR: homogeneous coverage at sample (%lld, %lld): exact %d, clipped %d\n",
                        (long long)ex, (long long)ey, !expect, expect);
          }
          clip_errors++;
        }
      }
    }
  }
}

void put_result(const homog::Result &r, bool det_positive, long long *a, long long *b, long long *c,
                int *box, int *plane, int *bary, int *flags) {
  for (int i = 0; i < 3; i++) {
    a[i] = r.edge[i].a;
    b[i] = r.edge[i].b;
    c[i] = r.edge[i].c;
    bary[i] = static_cast<int>(r.bary[i]);
  }
  box[0] = r.box.x0;
  box[1] = r.box.y0;
  box[2] = r.box.x1;
  box[3] = r.box.y1;
  plane[0] = static_cast<int>(r.z_ref);
  plane[1] = static_cast<int>(r.dzdx);
  plane[2] = static_cast<int>(r.dzdy);
  plane[3] = static_cast<int>(r.x_ref);
  plane[4] = static_cast<int>(r.y_ref);
  plane[5] = r.clamp;
  flags[0] = det_positive;
  flags[1] = (rng() & 1) ? det_positive : !det_positive;
}

homog::Viewport viewport(const Frame &f) {
  homog::Viewport vp;
  vp.x_scale = bits(f.width / 2.0);
  vp.x_offset = bits(f.width / 2.0);
  vp.y_scale = bits(-f.height / 2.0);
  vp.y_offset = bits(f.height / 2.0);
  return vp;
}

// Assembly and setup of a clip-space triangle; false when assembly would not send it on the
// homogeneous path
bool assemble(const Frame &f, const Clip c[3], homog::Vertex v[3], homog::Result *r, bool *dp) {
  const homog::Viewport vp = viewport(f);
  homog::Flags fl[3];
  for (int i = 0; i < 3; i++) v[i] = homog::transform(bits(c[i].x), bits(c[i].y), bits(c[i].z), bits(c[i].w), vp, &fl[i]);
  homog::wide_t det = 0;
  if (homog::classify(v, fl, &det) != 0) return false;
  *dp = det > 0;
  *r = homog::setup(v, f.width, f.height);
  return true;
}

}  // namespace

extern "C" {

void raster_homog_seed(int seed) { rng.seed(static_cast<uint64_t>(seed) * 0x9e3779b97f4a7c15ull + 3); }

// Mode 0: one vertex behind the eye; 1: a vertex at w = 0; 2: a vertex far outside the guard
// band. Returns 0 when the draw was not a homogeneous triangle (try again).
int raster_homog_make(int mode, int tx, int ty, int tw, int th, int width, int height, int msaa4,
                      long long *a, long long *b, long long *c, int *box, int *plane, int *bary,
                      int *flags) {
  const Frame f{tx, ty, tw, th, width, height, msaa4};
  const double cx = tx * tw + tw / 2.0, cy = ty * th + th / 2.0;
  Clip v[3];
  v[0] = at_pixel(f, cx + uniform(-3000, 3000), cy + uniform(-3000, 3000), uniform(0.5, 3.0));
  v[1] = at_pixel(f, cx + uniform(-3000, 3000), cy + uniform(-3000, 3000), uniform(0.5, 3.0));
  if (mode == 0) {
    v[2] = Clip{uniform(-3, 3), uniform(-3, 3), uniform(-2, 0), -uniform(0.05, 2.0)};
  } else if (mode == 1) {
    v[2] = Clip{uniform(-1, 1), uniform(-1, 1), uniform(0, 1), 0.0};
  } else {
    const double far = uniform(1.2e4, 1.0e6) * ((rng() & 1) ? 1 : -1);
    v[2] = at_pixel(f, cx + far, cy + uniform(-2000, 2000), uniform(0.5, 3.0));
  }
  homog::Vertex hv[3];
  homog::Result r;
  bool dp = false;
  if (!assemble(f, v, hv, &r, &dp)) return 0;
  if (hv[0].snapped && hv[1].snapped && hv[2].snapped) return 0;
  clip_check(f, v, r);
  put_result(r, dp, a, b, c, box, plane, bary, flags);
  return 1;
}

// A screen-path triangle (returned as its snapped vertices) and a homogeneous one across its
// edge from vertex 0 to vertex 1, whose far vertex is behind the eye or outside the guard band
int raster_homog_pair(int tx, int ty, int tw, int th, int width, int height, int msaa4, int *sx,
                      int *sy, int *screen_positive, long long *a, long long *b, long long *c,
                      int *box, int *plane, int *bary, int *flags) {
  const Frame f{tx, ty, tw, th, width, height, msaa4};
  const double cx = tx * tw + tw / 2.0, cy = ty * th + th / 2.0;
  Clip p[4];
  p[0] = at_pixel(f, cx + uniform(-40, 40), cy + uniform(-40, 40), uniform(0.5, 3.0));
  p[1] = at_pixel(f, cx + uniform(-40, 40), cy + uniform(-40, 40), uniform(0.5, 3.0));
  p[2] = at_pixel(f, cx + uniform(-60, 60), cy + uniform(-60, 60), uniform(0.5, 3.0));
  if (rng() & 1) {
    p[3] = Clip{uniform(-3, 3), uniform(-3, 3), uniform(-2, 0), -uniform(0.05, 2.0)};
  } else {
    p[3] = at_pixel(f, cx + uniform(1.2e4, 1e5) * ((rng() & 1) ? 1 : -1), cy + uniform(-3000, 3000),
                    uniform(0.5, 3.0));
  }
  const Clip screen_clip[3] = {p[0], p[1], p[2]};
  const Clip homog_clip[3] = {p[1], p[0], p[3]};
  homog::Vertex sv[3], hv[3];
  homog::Result sr, hr;
  bool sdp = false, hdp = false;
  if (!assemble(f, screen_clip, sv, &sr, &sdp) || !assemble(f, homog_clip, hv, &hr, &hdp)) return 0;
  if (!(sv[0].snapped && sv[1].snapped && sv[2].snapped)) return 0;
  if (hv[0].snapped && hv[1].snapped && hv[2].snapped) return 0;
  // The far vertices must lie on opposite sides of the shared edge
  homog::Vertex side[3] = {sv[0], sv[1], hv[2]};
  const homog::wide_t across = homog::determinant(side);
  if (across == 0 || ((across > 0) == sdp)) return 0;

  // The shared edge: edge 2 of the screen triangle, edge 2 of the homogeneous one
  negation_checked++;
  if (hr.edge[2].a != -sr.edge[2].a || hr.edge[2].b != -sr.edge[2].b ||
      hr.edge[2].c != -sr.edge[2].c || hr.shift[2] != 0) {
    negation_errors++;
    std::printf("ERROR: shared edge not exactly negated\n");
  }
  for (int i = 0; i < 3; i++) {
    sx[i] = static_cast<int>(sv[i].x);
    sy[i] = static_cast<int>(sv[i].y);
  }
  *screen_positive = sdp;
  clip_check(f, homog_clip, hr);
  put_result(hr, hdp, a, b, c, box, plane, bary, flags);
  return 1;
}

int raster_homog_finish() {
  std::printf("homogeneous: %ld samples against the clipped triangle, %ld of them inside (%ld "
              "within 1/64 pixel of an edge skipped), %ld shared edges across paths\n",
              clip_samples, clip_inside, clip_skipped, negation_checked);
  int errors = 0;
  if (clip_errors != 0) errors++;
  if (negation_errors != 0) errors++;
  if (clip_samples < 10000 || clip_inside < 10000 || negation_checked < 20) {
    std::printf("ERROR: too few homogeneous samples or shared edges\n");
    errors++;
  }
  return errors;
}
}
