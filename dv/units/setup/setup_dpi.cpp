// Stimulus script and scoreboard of the setup testbench

#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <vector>

#include "geometry_model.h"
#include "geometry_stimulus.h"

using namespace geometry;

namespace {

enum Kind { kTri = 0, kState = 1, kPassBegin = 2, kPassEnd = 3 };

struct Token {
  int kind = kTri;
  Area area;
  Triangle tri;
  int group = 0;  // mesh number, checked at its pass end
  int rate = 0;
  int far = 0;
};

struct Item {
  bool reset = false;
  Token token;
};

struct Expected {
  Token token;
  Area area;
  Setup result;
};

struct MeshCheck {
  int64_t x_min, y_min, x_max, y_max;
  std::vector<Setup> outputs;
  Area area;
};

std::deque<Item> script;
Token pending;
std::deque<Expected> expected;
Area current_area;
std::map<int, MeshCheck> meshes;
int errors = 0;
long checked = 0;
long far_checked = 0;
long mesh_samples = 0;
long box_checked = 0;
int rate_in_first = -1, rate_in_last = -1, rate_in_count = 0;
int rate_out_count = 0;

#define CHECK(cond, ...)                  \
  do {                                    \
    if (!(cond)) {                        \
      if (errors < 20) {                  \
        std::printf("ERROR: " __VA_ARGS__); \
        std::printf("\n");                \
      }                                   \
      errors++;                           \
    }                                     \
  } while (0)

void add(const Token &token) {
  Item item;
  item.token = token;
  script.push_back(item);
}

void add_pass(const Area &area, int group = 0, int rate = 0) {
  Token t;
  t.kind = kPassBegin;
  t.area = area;
  t.group = group;
  t.rate = rate;
  add(t);
}

void add_simple(int kind, int group = 0, int rate = 0) {
  Token t;
  t.kind = kind;
  t.area.width = 77;  // the area of these tokens is copied, not used
  t.area.height = 5;
  t.group = group;
  t.rate = rate;
  add(t);
}

void add_tri(const Triangle &tri, int group = 0, int rate = 0, int far = 0) {
  Token t;
  t.kind = kTri;
  t.tri = tri;
  t.group = group;
  t.rate = rate;
  t.far = far;
  add(t);
}

Triangle far_plane(bool reversed) {
  Triangle t;
  const int64_t xy[3][2] = {{768188, 512060}, {770749, 512060}, {768188, 514621}};
  for (int i = 0; i < 3; i++) {
    const int k = reversed ? (3 - i) % 3 : i;
    t.v[i].x = xy[k][0];
    t.v[i].y = xy[k][1];
    t.v[i].z = 0x3f800000u;
    t.v[i].w = 0x3f800000u;
    t.v[i].index = 100 + i;
  }
  t.det_positive = determinant(t.v) > 0;
  t.front_facing = t.det_positive;
  return t;
}

void build(uint64_t seed) {
  Stimulus gen(seed);

  // Far plane and pixel-centre triangles on a 3840x2160 area, 1x and 4x
  for (int msaa = 0; msaa < 2; msaa++) {
    Area uhd;
    uhd.width = 3840;
    uhd.height = 2160;
    uhd.msaa4 = msaa;
    add_pass(uhd);
    add_tri(far_plane(false), 0, 0, 1);
    add_tri(far_plane(true), 0, 0, 1);
    add_simple(kState);
    for (int n = 0; n < 40; n++) {
      Triangle t;
      do {
        for (int i = 0; i < 3; i++) {
          t.v[i].x = 256 * gen.range(0, 40) + 128;
          t.v[i].y = 256 * gen.range(0, 40) + 128;
        }
      } while (!gen.finish(t));
      add_tri(t);
    }
    add_simple(kPassEnd);
  }

  // Random passes with a reset in the middle of one
  for (int pass = 0; pass < 10; pass++) {
    add_pass(gen.random_area());
    const int count = static_cast<int>(gen.range(50, 200));
    Area area = script.back().token.area;
    for (int n = 0; n < count; n++) {
      if (gen.chance(5)) add_simple(kState);
      add_tri(gen.random_triangle(area));
      if (pass == 4 && n == count / 2) {
        Item item;
        item.reset = true;
        script.push_back(item);
      }
    }
    add_simple(kPassEnd);
  }

  // Meshes: jittered and on pixel centres, 1x and 4x
  int group = 1;
  for (int m = 0; m < 6; m++, group++) {
    Area area;
    area.width = 1024;
    area.height = 1024;
    area.msaa4 = m % 2;
    MeshCheck check;
    std::vector<Triangle> tris;
    do {
      tris = gen.mesh(area, m >= 4, check.x_min, check.y_min, check.x_max, check.y_max);
    } while (tris.empty());
    check.area = area;
    meshes[group] = check;
    add_pass(area, group);
    for (const auto &t : tris) add_tri(t, group);
    add_simple(kPassEnd, group);
  }

  // Slivers along bin lines
  for (int msaa = 0; msaa < 2; msaa++) {
    Area area;
    area.width = 1920;
    area.height = 1080;
    area.msaa4 = msaa;
    add_pass(area);
    for (int n = 0; n < 200; n++) add_tri(gen.sliver(area, gen.chance(50)));
    add_simple(kPassEnd);
  }

  // Rate: back-to-back triangles without gaps or back-pressure
  Area area;
  area.width = 1920;
  area.height = 1080;
  add_pass(area, 0, 1);
  for (int n = 0; n < 2000; n++) add_tri(gen.small_triangle(area, 4000), 0, 1);
  add_simple(kPassEnd, 0, 1);
}

void check_mesh(MeshCheck &mesh) {
  const Area &area = mesh.area;
  const int64_t px_lo = std::max<int64_t>(0, mesh.x_min / 256 - 2);
  const int64_t py_lo = std::max<int64_t>(0, mesh.y_min / 256 - 2);
  const int64_t px_hi = std::min<int64_t>(area.width - 1, mesh.x_max / 256 + 2);
  const int64_t py_hi = std::min<int64_t>(area.height - 1, mesh.y_max / 256 + 2);
  const int samples = sample_count(area);
  const int64_t columns = px_hi - px_lo + 1;
  std::vector<uint8_t> count((py_hi - py_lo + 1) * columns * samples, 0);

  for (const auto &s : mesh.outputs) {
    if (s.box.empty()) continue;
    for (int64_t py = std::max<int64_t>(s.box.y0, py_lo); py <= std::min<int64_t>(s.box.y1, py_hi);
         py++) {
      for (int64_t px = std::max<int64_t>(s.box.x0, px_lo);
           px <= std::min<int64_t>(s.box.x1, px_hi); px++) {
        for (int k = 0; k < samples; k++) {
          int64_t sx, sy;
          sample_position(area, static_cast<int>(px), static_cast<int>(py), k, sx, sy);
          if (inside(s.edge, sx, sy)) count[((py - py_lo) * columns + (px - px_lo)) * samples + k]++;
        }
      }
    }
  }

  for (int64_t py = py_lo; py <= py_hi; py++) {
    for (int64_t px = px_lo; px <= px_hi; px++) {
      for (int k = 0; k < samples; k++) {
        int64_t sx, sy;
        sample_position(area, static_cast<int>(px), static_cast<int>(py), k, sx, sy);
        const int n = count[((py - py_lo) * columns + (px - px_lo)) * samples + k];
        const bool interior = sx > mesh.x_min && sx < mesh.x_max && sy > mesh.y_min &&
                              sy < mesh.y_max;
        const bool outside = sx < mesh.x_min || sx > mesh.x_max || sy < mesh.y_min ||
                             sy > mesh.y_max;
        mesh_samples++;
        CHECK(!interior || n == 1, "mesh sample (%lld,%lld) covered %d times", (long long)sx,
              (long long)sy, n);
        CHECK(!outside || n == 0, "mesh sample (%lld,%lld) outside covered %d times",
              (long long)sx, (long long)sy, n);
        CHECK(n <= 1, "mesh sample (%lld,%lld) on the border covered %d times", (long long)sx,
              (long long)sy, n);
      }
    }
  }
}

// Every covered sample near a small triangle lies inside its box
void check_box(const Expected &e, const Setup &s) {
  int64_t min_x = e.token.tri.v[0].x, max_x = min_x, min_y = e.token.tri.v[0].y, max_y = min_y;
  for (int i = 1; i < 3; i++) {
    min_x = std::min(min_x, e.token.tri.v[i].x);
    max_x = std::max(max_x, e.token.tri.v[i].x);
    min_y = std::min(min_y, e.token.tri.v[i].y);
    max_y = std::max(max_y, e.token.tri.v[i].y);
  }
  const int64_t px_lo = std::max<int64_t>(0, min_x / 256 - 2);
  const int64_t px_hi = std::min<int64_t>(e.area.width - 1, max_x / 256 + 2);
  const int64_t py_lo = std::max<int64_t>(0, min_y / 256 - 2);
  const int64_t py_hi = std::min<int64_t>(e.area.height - 1, max_y / 256 + 2);
  if (px_hi < px_lo || py_hi < py_lo) return;
  if ((px_hi - px_lo + 1) * (py_hi - py_lo + 1) > 20000) return;
  box_checked++;
  for (int64_t py = py_lo; py <= py_hi; py++) {
    for (int64_t px = px_lo; px <= px_hi; px++) {
      for (int k = 0; k < sample_count(e.area); k++) {
        int64_t sx, sy;
        sample_position(e.area, static_cast<int>(px), static_cast<int>(py), k, sx, sy);
        if (!inside(s.edge, sx, sy)) continue;
        CHECK(!s.box.empty() && px >= s.box.x0 && px <= s.box.x1 && py >= s.box.y0 &&
                  py <= s.box.y1,
              "covered pixel (%lld,%lld) outside box", (long long)px, (long long)py);
      }
    }
  }
}

}  // namespace

extern "C" {

void setup_init(int seed) { build(static_cast<uint64_t>(seed) * 0x9e3779b97f4a7c15ull + 1); }

int setup_next(int *kind, int *width, int *height, int *msaa4, long long *x0, long long *y0,
               long long *x1, long long *y1, long long *x2, long long *y2, int *z0, int *z1,
               int *z2, int *w0, int *w1, int *w2, int *i0, int *i1, int *i2, int *det_positive,
               int *front_facing) {
  if (script.empty()) return 2;
  Item item = script.front();
  script.pop_front();
  if (item.reset) return 1;
  pending = item.token;
  const Token &t = pending;
  *kind = t.kind;
  *width = t.area.width;
  *height = t.area.height;
  *msaa4 = t.area.msaa4;
  *x0 = t.tri.v[0].x;
  *y0 = t.tri.v[0].y;
  *x1 = t.tri.v[1].x;
  *y1 = t.tri.v[1].y;
  *x2 = t.tri.v[2].x;
  *y2 = t.tri.v[2].y;
  *z0 = static_cast<int>(t.tri.v[0].z);
  *z1 = static_cast<int>(t.tri.v[1].z);
  *z2 = static_cast<int>(t.tri.v[2].z);
  *w0 = static_cast<int>(t.tri.v[0].w);
  *w1 = static_cast<int>(t.tri.v[1].w);
  *w2 = static_cast<int>(t.tri.v[2].w);
  *i0 = static_cast<int>(t.tri.v[0].index);
  *i1 = static_cast<int>(t.tri.v[1].index);
  *i2 = static_cast<int>(t.tri.v[2].index);
  *det_positive = t.tri.det_positive;
  *front_facing = t.tri.front_facing;
  return 0;
}

int setup_rate_mode() {
  if (pending.rate) return 1;
  for (const auto &e : expected) {
    if (e.token.rate) return 1;
  }
  return 0;
}

void setup_in(int cycle) {
  Expected e;
  e.token = pending;
  if (pending.kind == kPassBegin) current_area = pending.area;
  e.area = (pending.kind == kTri) ? current_area : pending.area;
  if (pending.kind == kTri) e.result = setup(pending.tri.v, current_area);
  expected.push_back(e);
  if (pending.rate && pending.kind == kTri) {
    if (rate_in_first < 0) rate_in_first = cycle;
    rate_in_last = cycle;
    rate_in_count++;
  }
}

void setup_reset() {
  expected.clear();
  current_area = Area();
  std::printf("reset with traffic in flight\n");
}

void setup_out(int cycle, int kind, int width, int height, int msaa4, int rec_kind, long long a0,
               long long a1, long long a2, long long b0, long long b1, long long b2, long long c0,
               long long c1, long long c2, int tie, int box_x0, int box_y0, int box_x1,
               int box_y1, long long vx0, long long vx1, long long vx2, long long vy0,
               long long vy1, long long vy2, int z_ref, int dzdx, int dzdy, int s0, int s1,
               int s2, int i0, int i1, int i2, int clamp, int det_positive, int front_facing,
               int record_kind, int spare_zero, int token_zero) {
  (void)cycle;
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
        "token %d area %dx%d/%d, expected %dx%d/%d", n, width, height, msaa4, e.area.width,
        e.area.height, e.area.msaa4);
  CHECK(rec_kind == 0, "token %d record kind %d", n, rec_kind);
  if (e.token.kind != kTri) {
    CHECK(token_zero, "token %d: non-triangle token with non-zero fields", n);
    return;
  }

  Setup rtl;
  const long long a[3] = {a0, a1, a2}, b[3] = {b0, b1, b2}, c[3] = {c0, c1, c2};
  for (int i = 0; i < 3; i++) {
    rtl.edge[i].a = a[i];
    rtl.edge[i].b = b[i];
    rtl.edge[i].c = c[i];
    rtl.edge[i].tie = (tie >> i) & 1;
  }
  rtl.box.x0 = box_x0;
  rtl.box.y0 = box_y0;
  rtl.box.x1 = box_x1;
  rtl.box.y1 = box_y1;
  const Setup &m = e.result;
  for (int i = 0; i < 3; i++) {
    CHECK(rtl.edge[i].a == m.edge[i].a && rtl.edge[i].b == m.edge[i].b &&
              rtl.edge[i].c == m.edge[i].c && rtl.edge[i].tie == m.edge[i].tie,
          "token %d edge %d: (%lld, %lld, %lld, %d), expected (%lld, %lld, %lld, %d)", n, i,
          (long long)rtl.edge[i].a, (long long)rtl.edge[i].b, (long long)rtl.edge[i].c,
          rtl.edge[i].tie, (long long)m.edge[i].a, (long long)m.edge[i].b,
          (long long)m.edge[i].c, m.edge[i].tie);
  }
  CHECK(box_x0 == m.box.x0 && box_y0 == m.box.y0 && box_x1 == m.box.x1 && box_y1 == m.box.y1,
        "token %d box (%d,%d)-(%d,%d), expected (%d,%d)-(%d,%d)", n, box_x0, box_y0, box_x1,
        box_y1, m.box.x0, m.box.y0, m.box.x1, m.box.y1);
  // Record coordinates are 24-bit fields; sign-extend them here
  auto coord = [](long long v) { return static_cast<long long>(static_cast<uint64_t>(v) << 40) >> 40; };
  const long long vx[3] = {coord(vx0), coord(vx1), coord(vx2)};
  const long long vy[3] = {coord(vy0), coord(vy1), coord(vy2)};
  const int idx[3] = {i0, i1, i2}, bary[3] = {s0, s1, s2};
  for (int i = 0; i < 3; i++) {
    CHECK(vx[i] == e.token.tri.v[i].x && vy[i] == e.token.tri.v[i].y,
          "token %d vertex %d (%lld,%lld), expected (%lld,%lld)", n, i, vx[i], vy[i],
          (long long)e.token.tri.v[i].x, (long long)e.token.tri.v[i].y);
    CHECK(static_cast<uint32_t>(idx[i]) == e.token.tri.v[i].index, "token %d index %d", n, i);
    CHECK(static_cast<uint32_t>(bary[i]) == m.bary[i], "token %d bary_scale %d %08x, expected %08x",
          n, i, bary[i], m.bary[i]);
  }
  CHECK(static_cast<uint32_t>(z_ref) == m.z_ref, "token %d z_ref %08x, expected %08x", n, z_ref,
        m.z_ref);
  CHECK(static_cast<uint32_t>(dzdx) == m.dzdx, "token %d dzdx %08x, expected %08x", n, dzdx,
        m.dzdx);
  CHECK(static_cast<uint32_t>(dzdy) == m.dzdy, "token %d dzdy %08x, expected %08x", n, dzdy,
        m.dzdy);
  CHECK(clamp == m.clamp, "token %d clamp %d, expected %d", n, clamp, m.clamp);
  CHECK(det_positive == e.token.tri.det_positive && front_facing == e.token.tri.front_facing,
        "token %d flags", n);
  CHECK(record_kind == 0 && spare_zero, "token %d record kind or spare bits", n);

  if (e.token.far) {
    far_checked++;
    CHECK(static_cast<uint32_t>(z_ref) == 0x3f800000u, "far plane z_ref %08x", z_ref);
    CHECK((static_cast<uint32_t>(dzdx) & 0x7fffffffu) == 0 &&
              (static_cast<uint32_t>(dzdy) & 0x7fffffffu) == 0,
          "far plane slopes %08x %08x", dzdx, dzdy);
  }

  check_box(e, rtl);

  if (e.token.group > 0) meshes[e.token.group].outputs.push_back(rtl);
  if (e.token.rate) rate_out_count++;
}

int setup_outstanding() { return static_cast<int>(expected.size()); }

int setup_finish(int cycle) {
  (void)cycle;
  for (auto &entry : meshes) {
    CHECK(!entry.second.outputs.empty(), "mesh %d produced no triangles", entry.first);
    check_mesh(entry.second);
  }
  CHECK(expected.empty(), "%zu tokens never came out", expected.size());
  CHECK(script.empty(), "stimulus not finished");
  double rate = 0.0;
  if (rate_in_count > 1) rate = double(rate_in_count - 1) / double(rate_in_last - rate_in_first);
  std::printf("setup: %ld tokens checked, %ld far-plane, %ld box scans, %ld mesh samples\n",
              checked, far_checked, box_checked, mesh_samples);
  std::printf("setup rate: %.3f triangles per clock over %d triangles (target 0.5)\n", rate,
              rate_in_count);
  CHECK(rate_out_count == rate_in_count && rate_in_count == 2000, "rate phase incomplete");
  CHECK(rate >= 0.5, "setup rate %.3f below one triangle every two clocks", rate);
  return errors;
}
}
