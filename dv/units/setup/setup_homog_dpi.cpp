// Stimulus script and scoreboard of the homogeneous setup testbench

#include <svdpi.h>

#include <cmath>
#include <cstdio>
#include <cstring>
#include <deque>
#include <random>

#include "geometry_model.h"
#include "homog_model.h"

namespace {

enum Kind { kTri = 0, kState = 1, kPassBegin = 2, kPassEnd = 3 };

struct Token {
  int kind = kTri;
  geometry::Area area;
  homog::Vertex v[3];
  bool homogeneous = false;
  bool det_positive = false;
  bool front_facing = false;
  bool rate = false;
  bool reset = false;
};

struct Expected {
  Token token;
  geometry::Area area;
  homog::Result homog;
  geometry::Setup screen;
};

std::deque<Token> script;
Token pending;
std::deque<Expected> expected;
geometry::Area current_area;
geometry::Area build_area;
std::mt19937_64 rng;
int errors = 0;
long checked = 0;
long homog_checked = 0;
long anchored = 0;
long centred = 0;
int rate_first = -1, rate_last = -1, rate_count = 0;

#define CHECK(cond, ...)                    \
  do {                                      \
    if (!(cond)) {                          \
      if (errors < 20) {                    \
        std::printf("ERROR: " __VA_ARGS__); \
        std::printf("\n");                  \
      }                                     \
      errors++;                             \
    }                                       \
  } while (0)

double uniform(double lo, double hi) {
  return std::uniform_real_distribution<double>(lo, hi)(rng);
}

uint32_t bits(double value) { return geometry::float_bits(static_cast<float>(value)); }

struct Clip {
  double x, y, z, w;
};

homog::Viewport viewport_for(const geometry::Area &area) {
  homog::Viewport vp;
  vp.x_scale = bits(area.width / 2.0);
  vp.x_offset = bits(area.width / 2.0);
  vp.y_scale = bits(-area.height / 2.0);
  vp.y_offset = bits(area.height / 2.0);
  return vp;
}

void add_pass(int width, int height, int msaa4) {
  Token t;
  t.kind = kPassBegin;
  t.area.width = width;
  t.area.height = height;
  t.area.msaa4 = msaa4;
  script.push_back(t);
  build_area = t.area;
}

// Runs the clip-space triangle through assembly; returns false when assembly drops it
bool add_clip(const Clip c[3], const geometry::Area &area, bool rate = false) {
  static uint32_t next_index = 1;
  const homog::Viewport vp = viewport_for(area);
  Token t;
  homog::Flags f[3];
  for (int i = 0; i < 3; i++) {
    t.v[i] = homog::transform(bits(c[i].x), bits(c[i].y), bits(c[i].z), bits(c[i].w), vp, &f[i]);
    t.v[i].index = next_index++;
  }
  homog::wide_t det = 0;
  if (homog::classify(t.v, f, &det) != 0) return false;
  t.kind = kTri;
  t.homogeneous = !(t.v[0].snapped && t.v[1].snapped && t.v[2].snapped);
  t.det_positive = det > 0;
  t.front_facing = (rng() & 1) ? t.det_positive : !t.det_positive;
  t.rate = rate;
  script.push_back(t);
  return true;
}

Clip random_clip() {
  Clip v;
  const int r = static_cast<int>(rng() % 100);
  v.w = uniform(0.2, 4.0);
  v.x = uniform(-1.3, 1.3) * v.w;
  v.y = uniform(-1.3, 1.3) * v.w;
  v.z = uniform(-0.2, 1.2) * v.w;
  if (r < 25) {
    v.w = -uniform(0.01, 3.0);
  } else if (r < 32) {
    v.w = 0.0;
  } else if (r < 45) {
    v.x = uniform(-1.0e5, 1.0e5);
    v.w = uniform(0.01, 0.5);
  } else if (r < 50) {
    v.w = uniform(1.0e-6, 1.0e-3);
  } else if (r < 53) {
    v.x *= 1.0e20;
    v.y *= 1.0e20;
    v.w *= 1.0e20;
  }
  return v;
}

void build(uint64_t seed) {
  rng.seed(seed);

  // A triangle before any pass has an empty box
  {
    geometry::Area none;
    none.width = 64;
    none.height = 64;
    const Clip c[3] = {{-0.5, -0.5, 0.5, 1.0}, {0.5, -0.5, 0.5, 1.0}, {0.2, 3.0, 0.5, -1.5}};
    add_clip(c, none);
  }

  // Directed triangles on a full-HD area
  add_pass(1920, 1080, 0);
  {
    const Clip spanning[3] = {{-0.5, -0.5, 0.5, 1.0}, {0.5, -0.5, 0.5, 1.0}, {0.2, 3.0, -2.0, -1.5}};
    add_clip(spanning, build_area);
    const Clip reversed[3] = {spanning[1], spanning[0], spanning[2]};
    add_clip(reversed, build_area);
    const Clip at_infinity[3] = {{-0.3, 0.2, 0.3, 1.0}, {0.4, 0.1, 0.6, 2.0}, {1.0, 0.5, 0.0, 0.0}};
    add_clip(at_infinity, build_area);
    const Clip unanchored[3] = {{-30.0, -1.0, 0.5, 1.0}, {40.0, 0.5, 0.5, 1.0}, {0.3, 2.0, 0.5, -1.0}};
    add_clip(unanchored, build_area);
    const Clip far_band[3] = {{0.1, 0.1, 0.5, 1.0}, {20.0, 0.2, 0.5, 1.0}, {0.0, -30.0, 0.5, 1.0}};
    add_clip(far_band, build_area);
  }

  // Random passes of mixed triangles and tokens
  for (int p = 0; p < 40; p++) {
    const int kind = static_cast<int>(rng() % 4);
    if (kind == 0) add_pass(1920, 1080, static_cast<int>(rng() & 1));
    else if (kind == 1) add_pass(3840, 2160, static_cast<int>(rng() & 1));
    else add_pass(1 + static_cast<int>(rng() % 4096), 1 + static_cast<int>(rng() % 4096), static_cast<int>(rng() & 1));
    const int count = 20 + static_cast<int>(rng() % 60);
    for (int n = 0; n < count; n++) {
      if (rng() % 10 == 0) {
        Token t;
        t.kind = kState;
        t.area.width = 77;
        t.area.height = 5;
        script.push_back(t);
        continue;
      }
      Clip c[3] = {random_clip(), random_clip(), random_clip()};
      add_clip(c, build_area);
    }
    Token end;
    end.kind = kPassEnd;
    script.push_back(end);
    if (p == 20) {
      Token reset;
      reset.reset = true;
      script.push_back(reset);
      add_pass(1920, 1080, 0);
    }
  }

  // Rate: homogeneous triangles back to back
  add_pass(1920, 1080, 0);
  for (int n = 0; n < 200;) {
    Clip c[3] = {{uniform(-0.9, 0.9), uniform(-0.9, 0.9), 0.5, 1.0},
                 {uniform(-0.9, 0.9), uniform(-0.9, 0.9), 0.5, 1.0},
                 {uniform(-2.0, 2.0), uniform(-2.0, 2.0), 0.5, -1.0}};
    if (add_clip(c, build_area, true)) n++;
  }
}

}  // namespace

extern "C" {

void homog_init(int seed) { build(static_cast<uint64_t>(seed) * 0x9e3779b97f4a7c15ull + 7); }

int homog_next(int *kind, int *width, int *height, int *msaa4, long long *x, long long *y,
               long long *w, int *scale_exp, int *snapped, int *z, int *w_clip, int *index,
               int *homogeneous, int *det_positive, int *front_facing) {
  if (script.empty()) return 2;
  pending = script.front();
  script.pop_front();
  if (pending.reset) return 1;
  *kind = pending.kind;
  *width = pending.area.width;
  *height = pending.area.height;
  *msaa4 = pending.area.msaa4;
  for (int i = 0; i < 3; i++) {
    x[i] = pending.v[i].x;
    y[i] = pending.v[i].y;
    w[i] = pending.v[i].w;
    scale_exp[i] = pending.v[i].scale_exp;
    snapped[i] = pending.v[i].snapped;
    z[i] = static_cast<int>(pending.v[i].z);
    w_clip[i] = static_cast<int>(pending.v[i].w_clip);
    index[i] = static_cast<int>(pending.v[i].index);
  }
  *homogeneous = pending.homogeneous;
  *det_positive = pending.det_positive;
  *front_facing = pending.front_facing;
  return 0;
}

int homog_rate_mode() {
  if (pending.rate) return 1;
  for (const auto &e : expected) {
    if (e.token.rate) return 1;
  }
  return 0;
}

void homog_in(int cycle) {
  Expected e;
  e.token = pending;
  if (pending.kind == kPassBegin) current_area = pending.area;
  e.area = (pending.kind == kTri) ? current_area : pending.area;
  if (pending.kind == kTri) {
    if (pending.homogeneous) {
      e.homog = homog::setup(pending.v, current_area.width, current_area.height);
    } else {
      geometry::Vertex v[3];
      for (int i = 0; i < 3; i++) {
        v[i].x = pending.v[i].x;
        v[i].y = pending.v[i].y;
        v[i].z = pending.v[i].z;
        v[i].w = pending.v[i].w_clip;
        v[i].index = pending.v[i].index;
      }
      e.screen = geometry::setup(v, current_area);
    }
    if (pending.rate) {
      if (rate_first < 0) rate_first = cycle;
      rate_last = cycle;
      rate_count++;
    }
  }
  expected.push_back(e);
}

void homog_reset() {
  expected.clear();
  current_area = geometry::Area();
  std::printf("reset with traffic in flight\n");
}

void homog_out(int cycle, int kind, int width, int height, int msaa4, int rec_kind,
               const long long *a, const long long *b, const long long *c, const int *tie,
               const int *box, const int *bary, int z_ref, int dzdx, int dzdy, int x_ref,
               int y_ref, int clamp, const int *index, int det_positive, int front_facing,
               int record_ok, int token_zero, const int *screen) {
  (void)cycle;
  // Record coordinates are 24-bit fields
  auto coord = [](long long v) { return static_cast<long long>(static_cast<uint64_t>(v) << 40) >> 40; };
  x_ref = static_cast<int>(coord(x_ref));
  y_ref = static_cast<int>(coord(y_ref));
  if (expected.empty()) {
    CHECK(false, "output token with none expected");
    return;
  }
  const Expected e = expected.front();
  expected.pop_front();
  checked++;
  const int n = static_cast<int>(checked);
  CHECK(kind == e.token.kind, "token %d kind %d, expected %d", n, kind, e.token.kind);
  CHECK(width == e.area.width && height == e.area.height && msaa4 == e.area.msaa4,
        "token %d area %dx%d, expected %dx%d", n, width, height, e.area.width, e.area.height);
  if (e.token.kind != kTri) {
    CHECK(rec_kind == 0 && token_zero, "token %d: non-triangle token with non-zero fields", n);
    return;
  }
  if (!e.token.homogeneous) {
    const geometry::Setup &m = e.screen;
    CHECK(rec_kind == 0, "token %d: screen triangle with record kind %d", n, rec_kind);
    for (int i = 0; i < 3; i++) {
      CHECK(a[i] == m.edge[i].a && b[i] == m.edge[i].b && c[i] == m.edge[i].c &&
                tie[i] == m.edge[i].tie,
            "token %d screen edge %d", n, i);
      CHECK(coord(screen[i]) == e.token.v[i].x && coord(screen[3 + i]) == e.token.v[i].y &&
                static_cast<uint32_t>(screen[6 + i]) == m.bary[i] &&
                static_cast<uint32_t>(screen[9 + i]) == e.token.v[i].index,
            "token %d screen record vertex %d", n, i);
    }
    CHECK(static_cast<uint32_t>(screen[12]) == m.z_ref && static_cast<uint32_t>(screen[13]) == m.dzdx &&
              static_cast<uint32_t>(screen[14]) == m.dzdy,
          "token %d screen plane", n);
    CHECK(box[0] == m.box.x0 && box[1] == m.box.y0 && box[2] == m.box.x1 && box[3] == m.box.y1,
          "token %d screen box", n);
    return;
  }

  const homog::Result &m = e.homog;
  homog_checked++;
  if (m.x_ref == 128 * e.area.width && m.y_ref == 128 * e.area.height) centred++;
  else anchored++;
  CHECK(rec_kind == 1, "token %d: homogeneous triangle with record kind %d", n, rec_kind);
  CHECK(((m.det > 0) == e.token.det_positive), "token %d: model det sign disagrees", n);
  for (int i = 0; i < 3; i++) {
    CHECK(a[i] == m.edge[i].a && b[i] == m.edge[i].b && c[i] == m.edge[i].c &&
              tie[i] == m.edge[i].tie,
          "token %d edge %d (%lld, %lld, %lld, %d), expected (%lld, %lld, %lld, %d), shift %d", n,
          i, a[i], b[i], c[i], tie[i], (long long)m.edge[i].a, (long long)m.edge[i].b,
          (long long)m.edge[i].c, m.edge[i].tie, m.shift[i]);
    CHECK(static_cast<uint32_t>(bary[i]) == m.bary[i], "token %d bary_scale %d %08x, expected %08x",
          n, i, bary[i], m.bary[i]);
    CHECK(static_cast<uint32_t>(index[i]) == e.token.v[i].index, "token %d index %d", n, i);
  }
  CHECK(box[0] == m.box.x0 && box[1] == m.box.y0 && box[2] == m.box.x1 && box[3] == m.box.y1,
        "token %d box (%d,%d)-(%d,%d), expected (%d,%d)-(%d,%d)", n, box[0], box[1], box[2],
        box[3], m.box.x0, m.box.y0, m.box.x1, m.box.y1);
  CHECK(static_cast<uint32_t>(z_ref) == m.z_ref, "token %d z_ref %08x, expected %08x", n, z_ref,
        m.z_ref);
  CHECK(static_cast<uint32_t>(dzdx) == m.dzdx, "token %d dzdx %08x, expected %08x", n, dzdx,
        m.dzdx);
  CHECK(static_cast<uint32_t>(dzdy) == m.dzdy, "token %d dzdy %08x, expected %08x", n, dzdy,
        m.dzdy);
  CHECK(x_ref == m.x_ref && y_ref == m.y_ref, "token %d anchor (%d, %d), expected (%lld, %lld)",
        n, x_ref, y_ref, (long long)m.x_ref, (long long)m.y_ref);
  CHECK(clamp == m.clamp, "token %d clamp %d, expected %d", n, clamp, m.clamp);
  CHECK(det_positive == e.token.det_positive && front_facing == e.token.front_facing,
        "token %d flags", n);
  CHECK(record_ok, "token %d: record kind, reserved bits or record edges and box", n);
}

int homog_outstanding() { return static_cast<int>(expected.size()); }

int homog_finish(int cycle) {
  (void)cycle;
  CHECK(expected.empty(), "%zu tokens never came out", expected.size());
  CHECK(script.empty(), "stimulus not finished");
  double rate = 0.0;
  if (rate_count > 1) rate = double(rate_count - 1) / double(rate_last - rate_first);
  std::printf("setup_homog: %ld tokens checked, %ld homogeneous (%ld anchored at a vertex, %ld at "
              "the centre)\n",
              checked, homog_checked, anchored, centred);
  std::printf("setup_homog rate: %.3f homogeneous triangles per clock (limit 1/8)\n", rate);
  CHECK(homog_checked > 500 && centred > 10 && anchored > 10, "too few homogeneous triangles");
  CHECK(rate >= 0.124, "homogeneous rate %.3f below one triangle every eight clocks", rate);
  return errors;
}
}
