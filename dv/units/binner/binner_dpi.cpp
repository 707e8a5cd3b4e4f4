// Stimulus script and scoreboard of the binner testbench

#include <algorithm>
#include <cstdio>
#include <deque>
#include <random>
#include <vector>

#include "geometry_model.h"
#include "geometry_stimulus.h"
#include "homog_model.h"

using namespace geometry;

namespace {

enum Kind { kTri = 0, kState = 1, kPassBegin = 2, kPassEnd = 3 };
enum Phase { kNormal = 0, kRate = 1, kLarge = 2, kHomog = 3 };

struct Token {
  int kind = kTri;
  Area area;
  Setup setup;
  uint64_t serial = 0;
  int phase = kNormal;
  int rec_kind = 0;
};

struct Item {
  bool reset = false;
  Token token;
};

struct Expected {
  Token token;
  std::vector<Beat> beats;
  size_t next = 0;
  std::vector<std::pair<int, int>> listed;
};

std::deque<Item> script;
Token pending;
std::deque<Expected> expected;
uint64_t serial = 1;
int errors = 0;
long beats_checked = 0, tokens_checked = 0, scans = 0, scan_samples = 0, hits_total = 0;
long rate_count = 0, rate_first = -1, rate_last = -1, rate_out = 0;
long large_first = -1, large_last_out = -1, large_steps = 0, large_count = 0, large_out = 0;
long homog_first = -1, homog_last_out = -1, homog_steps = 0, homog_count = 0, homog_out = 0;
long homog_hits = 0;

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

Area area_state;

void add_token(Token t) {
  t.serial = serial++;
  Item item;
  item.token = t;
  script.push_back(item);
}

void add_pass(const Area &area, int phase = kNormal) {
  Token t;
  t.kind = kPassBegin;
  t.area = area;
  t.phase = phase;
  area_state = area;
  add_token(t);
}

void add_simple(int kind, int phase = kNormal) {
  Token t;
  t.kind = kind;
  t.area = area_state;
  t.phase = phase;
  add_token(t);
}

void add_tri(const Triangle &tri, int phase = kNormal) {
  Token t;
  t.kind = kTri;
  t.area = area_state;
  t.setup = setup(tri.v, area_state);
  t.phase = phase;
  add_token(t);
}

// Homogeneous triangle from clip space through the assembly rules and setup; false if dropped
bool add_homog(const double clip[3][4], int phase = kNormal) {
  homog::Viewport vp;
  vp.x_scale = float_bits(static_cast<float>(area_state.width / 2.0));
  vp.x_offset = vp.x_scale;
  vp.y_scale = float_bits(static_cast<float>(-area_state.height / 2.0));
  vp.y_offset = float_bits(static_cast<float>(area_state.height / 2.0));
  homog::Vertex v[3];
  homog::Flags f[3];
  for (int i = 0; i < 3; i++) {
    v[i] = homog::transform(float_bits(static_cast<float>(clip[i][0])),
                            float_bits(static_cast<float>(clip[i][1])),
                            float_bits(static_cast<float>(clip[i][2])),
                            float_bits(static_cast<float>(clip[i][3])), vp, &f[i]);
  }
  homog::wide_t det = 0;
  if (homog::classify(v, f, &det) != 0) return false;
  if (v[0].snapped && v[1].snapped && v[2].snapped) return false;
  const homog::Result r = homog::setup(v, area_state.width, area_state.height);
  Token t;
  t.kind = kTri;
  t.area = area_state;
  for (int i = 0; i < 3; i++) {
    t.setup.edge[i].a = r.edge[i].a;
    t.setup.edge[i].b = r.edge[i].b;
    t.setup.edge[i].c = r.edge[i].c;
    t.setup.edge[i].tie = r.edge[i].tie;
  }
  t.setup.box = r.box;
  t.phase = phase;
  t.rec_kind = 1;
  add_token(t);
  return true;
}

int box_bins(const Box &box) {
  if (box.empty()) return 0;
  return (box.x1 / 32 - box.x0 / 32 + 1) * (box.y1 / 32 - box.y0 / 32 + 1);
}

int box_steps(const Box &box) {
  if (box.empty()) return 1;
  return ((box.x1 / 32 - box.x0 / 32) / 2 + 1) * ((box.y1 / 32 - box.y0 / 32) / 2 + 1);
}

void build(uint64_t seed) {
  Stimulus gen(seed);

  // Far plane and large triangles on a 3840x2160 area
  for (int msaa = 0; msaa < 2; msaa++) {
    Area uhd;
    uhd.width = 3840;
    uhd.height = 2160;
    uhd.msaa4 = msaa;
    add_pass(uhd);
    Triangle far;
    const int64_t xy[3][2] = {{768188, 512060}, {770749, 512060}, {768188, 514621}};
    for (int i = 0; i < 3; i++) {
      far.v[i].x = xy[i][0];
      far.v[i].y = xy[i][1];
    }
    gen.finish(far);
    add_tri(far);
    for (int n = 0; n < 20; n++) add_tri(gen.random_triangle(uhd));
    add_simple(kState);
    add_simple(kPassEnd);
  }

  // Random passes, a reset in the middle of one
  for (int pass = 0; pass < 12; pass++) {
    add_pass(gen.random_area());
    const int count = static_cast<int>(gen.range(50, 150));
    for (int n = 0; n < count; n++) {
      if (gen.chance(5)) add_simple(kState);
      if (gen.chance(50)) {
        add_tri(gen.small_triangle(area_state, gen.chance(50) ? 3000 : 40000));
      } else {
        add_tri(gen.random_triangle(area_state));
      }
      if (pass == 5 && n == count / 2) {
        Item item;
        item.reset = true;
        script.push_back(item);
      }
    }
    add_simple(kPassEnd);
  }

  // Slivers on bin lines, and triangles with corners on pixel centres and bin corners
  for (int msaa = 0; msaa < 2; msaa++) {
    Area area;
    area.width = 1920;
    area.height = 1080;
    area.msaa4 = msaa;
    add_pass(area);
    for (int n = 0; n < 300; n++) add_tri(gen.sliver(area, gen.chance(50)));
    for (int n = 0; n < 200; n++) {
      Triangle t;
      do {
        for (int i = 0; i < 3; i++) {
          const int64_t bx = gen.range(0, 8);
          const int64_t by = gen.range(0, 8);
          t.v[i].x = 8192 * bx + (gen.chance(50) ? 0 : 128 + 256 * gen.range(-2, 2));
          t.v[i].y = 8192 * by + (gen.chance(50) ? 0 : 128 + 256 * gen.range(-2, 2));
        }
      } while (!gen.finish(t));
      add_tri(t);
    }
    add_simple(kPassEnd);
  }

  // Rate on triangles whose box covers at most four bins
  Area area;
  area.width = 1920;
  area.height = 1080;
  area.msaa4 = 0;
  add_pass(area, kRate);
  for (int n = 0; n < 2000;) {
    Triangle t = gen.small_triangle(area, 6000);
    const Setup s = setup(t.v, area);
    if (box_bins(s.box) > 4) continue;
    add_tri(t, kRate);
    n++;
  }
  add_simple(kPassEnd, kRate);

  // Sustained walk over large boxes
  area.msaa4 = 1;
  add_pass(area, kLarge);
  for (int n = 0; n < 20; n++) add_tri(gen.random_triangle(area), kLarge);
  add_simple(kPassEnd, kLarge);

  // Homogeneous triangles: one vertex behind the eye, a vertex at w = 0, vertices far outside
  // the guard band; small areas so that every listed set is scanned
  std::mt19937_64 rng(seed);
  auto uni = [&](double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); };
  for (int p = 0; p < 6; p++) {
    Area small;
    small.width = 200 + static_cast<int>(rng() % 500);
    small.height = 100 + static_cast<int>(rng() % 400);
    small.msaa4 = p & 1;
    add_pass(small);
    const double spanning[3][4] = {{-0.5, -0.5, 0.5, 1.0}, {0.5, -0.5, 0.5, 1.0}, {0.2, 3.0, -2.0, -1.5}};
    add_homog(spanning);
    const double infinity[3][4] = {{-0.3, 0.2, 0.3, 1.0}, {0.4, 0.1, 0.6, 2.0}, {1.0, 0.5, 0.0, 0.0}};
    add_homog(infinity);
    for (int n = 0; n < 40;) {
      double c[3][4];
      for (int i = 0; i < 3; i++) {
        c[i][3] = uni(0.2, 2.0);
        c[i][0] = uni(-1.2, 1.2) * c[i][3];
        c[i][1] = uni(-1.2, 1.2) * c[i][3];
        c[i][2] = 0.5 * c[i][3];
        const int r = static_cast<int>(rng() % 6);
        if (r == 0) c[i][3] = -uni(0.05, 2.0);
        if (r == 1) c[i][3] = 0.0;
        if (r == 2) c[i][0] = uni(-2.0e4, 2.0e4) * c[i][3];
      }
      if (add_homog(c)) n++;
      if (rng() % 5 == 0) add_tri(gen.random_triangle(small));
    }
    add_simple(kPassEnd);
  }

  // Sustained walk over the whole area for homogeneous triangles
  Area hd;
  hd.width = 1920;
  hd.height = 1080;
  add_pass(hd, kHomog);
  for (int n = 0; n < 8;) {
    const double c[3][4] = {{uni(-0.9, 0.9), uni(-0.9, 0.9), 0.5, 1.0},
                            {uni(-0.9, 0.9), uni(-0.9, 0.9), 0.5, 1.0},
                            {uni(-2.0, 2.0), uni(-2.0, 2.0), 0.5, -1.0}};
    if (add_homog(c, kHomog)) n++;
  }
  add_simple(kPassEnd, kHomog);

}

int walk_index(const Box &box, int bx, int by) {
  const int bx_lo = box.x0 / 32, by_lo = box.y0 / 32, bx_hi = box.x1 / 32;
  const int columns = (bx_hi - bx_lo) / 2 + 1;
  const int step = ((by - by_lo) / 2) * columns + (bx - bx_lo) / 2;
  return step * 4 + ((by - by_lo) % 2) * 2 + (bx - bx_lo) % 2;
}

// Listed bins: once each, in walk order, inside the box, and every bin with a covered sample
void check_triangle(const Expected &e) {
  const Setup &s = e.token.setup;
  const Area &area = e.token.area;
  int last = -1;
  for (const auto &bin : e.listed) {
    CHECK(!s.box.empty() && bin.first >= s.box.x0 / 32 && bin.first <= s.box.x1 / 32 &&
              bin.second >= s.box.y0 / 32 && bin.second <= s.box.y1 / 32,
          "token %llu bin (%d,%d) outside the box", (unsigned long long)e.token.serial,
          bin.first, bin.second);
    if (s.box.empty()) continue;
    const int index = walk_index(s.box, bin.first, bin.second);
    CHECK(index > last, "token %llu bin (%d,%d) repeated or out of walk order",
          (unsigned long long)e.token.serial, bin.first, bin.second);
    last = index;
  }
  if (s.box.empty()) return;
  const long pixels = long(s.box.x1 - s.box.x0 + 1) * long(s.box.y1 - s.box.y0 + 1);
  if (pixels > 300000) return;
  scans++;
  std::vector<char> seen(128 * 128, 0);
  for (const auto &bin : e.listed) seen[bin.second * 128 + bin.first] = 1;
  for (int py = s.box.y0; py <= s.box.y1; py++) {
    for (int px = s.box.x0; px <= s.box.x1; px++) {
      if (seen[(py / 32) * 128 + px / 32]) continue;
      for (int k = 0; k < sample_count(area); k++) {
        int64_t sx, sy;
        sample_position(area, px, py, k, sx, sy);
        scan_samples++;
        CHECK(!inside(s.edge, sx, sy), "token %llu covered pixel (%d,%d) in unlisted bin",
              (unsigned long long)e.token.serial, px, py);
      }
    }
  }
}

}  // namespace

extern "C" {

void binner_init(int seed) { build(static_cast<uint64_t>(seed) * 0x9e3779b97f4a7c15ull + 7); }

int binner_next(int *kind, int *width, int *height, int *msaa4, long long *serial_out,
                long long *a0, long long *a1, long long *a2, long long *b0, long long *b1,
                long long *b2, long long *c0, long long *c1, long long *c2, int *tie, int *x0,
                int *y0, int *x1, int *y1) {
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
  *serial_out = static_cast<long long>(t.serial);
  const Setup &s = t.setup;
  *a0 = s.edge[0].a;
  *a1 = s.edge[1].a;
  *a2 = s.edge[2].a;
  *b0 = s.edge[0].b;
  *b1 = s.edge[1].b;
  *b2 = s.edge[2].b;
  *c0 = s.edge[0].c;
  *c1 = s.edge[1].c;
  *c2 = s.edge[2].c;
  *tie = s.edge[0].tie | (s.edge[1].tie << 1) | (s.edge[2].tie << 2);
  const Box box = (t.kind == kTri) ? s.box : Box{0, 0, 0, 0};
  *x0 = box.x0;
  *y0 = box.y0;
  *x1 = box.x1;
  *y1 = box.y1;
  return 0;
}

int binner_pending_rec_kind() { return pending.rec_kind; }

int binner_rate_mode() {
  if (pending.phase != kNormal) return 1;
  for (const auto &e : expected) {
    if (e.token.phase != kNormal) return 1;
  }
  return 0;
}

void binner_in(int cycle) {
  Expected e;
  e.token = pending;
  if (pending.kind == kTri) {
    e.beats = bin(pending.setup.edge, pending.setup.box, pending.area.msaa4);
  } else {
    e.beats.push_back(Beat());
    e.beats.back().first = 1;
    e.beats.back().last = 1;
  }
  expected.push_back(e);
  if (pending.phase == kRate && pending.kind == kTri) {
    if (rate_first < 0) rate_first = cycle;
    rate_last = cycle;
    rate_count++;
  }
  if (pending.phase == kHomog && pending.kind == kTri) {
    if (homog_first < 0) homog_first = cycle;
    homog_steps += box_steps(pending.setup.box);
    homog_count++;
  }
  if (pending.phase == kLarge && pending.kind == kTri) {
    if (large_first < 0) large_first = cycle;
    large_steps += box_steps(pending.setup.box);
    large_count++;
  }
}

void binner_reset() {
  expected.clear();
  std::printf("reset with traffic in flight\n");
}

void binner_out(int cycle, int kind, int width, int height, int msaa4, int first, int last,
                int rec_kind, long long serial_in, int record_ok, int valid, int bx0, int bx1,
                int bx2, int bx3, int by0, int by1, int by2, int by3, int bin_hits,
                int tri_binned) {
  if (expected.empty()) {
    CHECK(false, "beat with none expected");
    return;
  }
  Expected &e = expected.front();
  const Beat &m = e.beats[e.next];
  const unsigned long long n = e.token.serial;
  beats_checked++;
  CHECK(static_cast<uint64_t>(serial_in) == e.token.serial && record_ok,
        "token %llu beat carries record of token %lld", n, serial_in);
  CHECK(kind == e.token.kind && rec_kind == e.token.rec_kind, "token %llu kind %d", n, kind);
  CHECK(width == e.token.area.width && height == e.token.area.height &&
            msaa4 == e.token.area.msaa4,
        "token %llu area", n);
  CHECK(first == m.first && last == m.last, "token %llu beat %zu first/last %d%d, expected %d%d",
        n, e.next, first, last, m.first, m.last);
  const int bx[4] = {bx0, bx1, bx2, bx3}, by[4] = {by0, by1, by2, by3};
  int count = 0;
  for (int k = 0; k < 4; k++) {
    const int v = (valid >> k) & 1;
    CHECK(v == m.valid[k] && bx[k] == m.bx[k] && by[k] == m.by[k],
          "token %llu beat %zu slot %d: %d (%d,%d), expected %d (%d,%d)", n, e.next, k, v, bx[k],
          by[k], m.valid[k], m.bx[k], m.by[k]);
    if (v) {
      count++;
      e.listed.push_back(std::make_pair(bx[k], by[k]));
    }
  }
  hits_total += count;
  CHECK(bin_hits == count, "token %llu bin_hits %d, expected %d", n, bin_hits, count);
  CHECK(tri_binned == (first && kind == kTri && count > 0 ? 1 : 0), "token %llu tri_binned %d",
        n, tri_binned);
  if (e.token.phase == kRate && e.token.kind == kTri && last) rate_out++;
  if (e.token.rec_kind == 1) homog_hits += count;
  if (e.token.phase == kHomog && e.token.kind == kTri && last) {
    homog_out++;
    homog_last_out = cycle;
  }
  if (e.token.phase == kLarge && e.token.kind == kTri && last) {
    large_out++;
    large_last_out = cycle;
  }
  e.next++;
  if (e.next == e.beats.size() || last) {
    CHECK(e.next == e.beats.size(), "token %llu ended after %zu of %zu beats", n, e.next,
          e.beats.size());
    if (e.token.kind == kTri) check_triangle(e);
    tokens_checked++;
    expected.pop_front();
  }
}

int binner_outstanding() { return static_cast<int>(expected.size()); }

int binner_finish() {
  CHECK(expected.empty(), "%zu tokens never finished", expected.size());
  CHECK(script.empty(), "stimulus not finished");
  const double clocks =
      rate_count > 1 ? double(rate_last - rate_first) / double(rate_count - 1) : 0.0;
  const double steps =
      large_last_out > large_first ? double(large_steps) / double(large_last_out - large_first)
                                   : 0.0;
  std::printf("binner: %ld tokens, %ld beats, %ld hits checked, %ld triangles scanned over %ld samples\n",
              tokens_checked, beats_checked, hits_total, scans, scan_samples);
  std::printf("binner rate: %.3f clocks per triangle over %ld triangles of up to four bins (target 2)\n",
              clocks, rate_count);
  std::printf("binner walk: %.3f 2x2 steps per clock (%.2f bins per clock) over %ld large triangles\n",
              steps, 4.0 * steps, large_count);
  CHECK(rate_count == 2000 && rate_out == rate_count, "rate phase incomplete");
  CHECK(clocks > 0.0 && clocks <= 2.0, "binner takes %.3f clocks per small triangle", clocks);
  CHECK(large_out == large_count && large_count == 20, "large phase incomplete");
  CHECK(steps >= 0.95, "binner walks only %.3f steps per clock", steps);
  const double homog_rate =
      homog_last_out > homog_first ? double(homog_steps) / double(homog_last_out - homog_first)
                                   : 0.0;
  std::printf("binner homogeneous: %ld hits; full-area walk %.3f steps per clock over %ld triangles\n",
              homog_hits, homog_rate, homog_count);
  CHECK(homog_out == homog_count && homog_count == 8, "homogeneous phase incomplete");
  CHECK(homog_rate >= 0.95, "homogeneous walk %.3f steps per clock", homog_rate);
  CHECK(homog_hits > 1000, "too few homogeneous bin hits");
  return errors;
}
}
