// Homogeneous-path groups for the interpolator test: triangles from clip space through the
// assembly and setup models, with a block that holds covered pixel centres

#include <cstdint>
#include <random>

#include "homog_model.h"

namespace {

std::mt19937_64 rng(5);
long made = 0;

double uniform(double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); }

uint32_t bits(double value) { return geometry::float_bits(static_cast<float>(value)); }

__int128 edge_value(const homog::Edge &e, int64_t sx, int64_t sy) {
  return static_cast<__int128>(e.a) * sx + static_cast<__int128>(e.b) * sy + e.c;
}

}  // namespace

extern "C" {

void interp_homog_seed(int seed) { rng.seed(static_cast<uint64_t>(seed) * 0x9e3779b97f4a7c15ull + 11); }

// Returns 1 with the group fields of a homogeneous triangle and a block that covers at least one
// pixel centre; 0 when this draw failed (try again)
int interp_homog_group(long long *e, long long *a, long long *b, int *bary, int *plane,
                       int *block) {
  const int width = 1920, height = 1080;
  homog::Viewport vp;
  vp.x_scale = bits(width / 2.0);
  vp.x_offset = bits(width / 2.0);
  vp.y_scale = bits(-height / 2.0);
  vp.y_offset = bits(height / 2.0);
  double clip[3][4];
  for (int i = 0; i < 2; i++) {
    clip[i][3] = uniform(0.3, 3.0);
    clip[i][0] = uniform(-1.5, 1.5) * clip[i][3];
    clip[i][1] = uniform(-1.5, 1.5) * clip[i][3];
    clip[i][2] = uniform(0.0, 1.0) * clip[i][3];
  }
  const int mode = static_cast<int>(rng() % 3);
  clip[2][3] = (mode == 0) ? -uniform(0.05, 2.0) : (mode == 1) ? 0.0 : uniform(0.02, 0.2);
  clip[2][0] = uniform(-3, 3) * ((mode == 2) ? 20.0 : 1.0);
  clip[2][1] = uniform(-3, 3);
  clip[2][2] = uniform(-1, 1);
  homog::Vertex v[3];
  homog::Flags f[3];
  for (int i = 0; i < 3; i++) {
    v[i] = homog::transform(bits(clip[i][0]), bits(clip[i][1]), bits(clip[i][2]), bits(clip[i][3]),
                            vp, &f[i]);
  }
  homog::wide_t det = 0;
  if (homog::classify(v, f, &det) != 0) return 0;
  if (v[0].snapped && v[1].snapped && v[2].snapped) return 0;
  const homog::Result r = homog::setup(v, width, height);

  // A block with a covered pixel centre
  for (int attempt = 0; attempt < 200; attempt++) {
    const int bx = static_cast<int>(rng() % (width / 8));
    const int by = static_cast<int>(rng() % (height / 8));
    bool any = false;
    for (int p = 0; p < 64 && !any; p++) {
      const int64_t sx = 2048 * int64_t(bx) + 256 * (p % 8) + 128;
      const int64_t sy = 2048 * int64_t(by) + 256 * (p / 8) + 128;
      bool in = true;
      for (int i = 0; i < 3; i++) in = in && edge_value(r.edge[i], sx, sy) >= 0;
      any = in;
    }
    if (!any) continue;
    for (int i = 0; i < 3; i++) {
      e[i] = static_cast<long long>(edge_value(r.edge[i], 2048 * int64_t(bx) + 128, 2048 * int64_t(by) + 128));
      a[i] = r.edge[i].a;
      b[i] = r.edge[i].b;
      bary[i] = static_cast<int>(r.bary[i]);
    }
    plane[0] = static_cast<int>(r.z_ref);
    plane[1] = static_cast<int>(r.dzdx);
    plane[2] = static_cast<int>(r.dzdy);
    plane[3] = static_cast<int>(r.x_ref);
    plane[4] = static_cast<int>(r.y_ref);
    plane[5] = r.clamp;
    block[0] = bx;
    block[1] = by;
    made++;
    return 1;
  }
  return 0;
}

int interp_homog_count() { return static_cast<int>(made); }
}
