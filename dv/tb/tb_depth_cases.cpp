// Top-level depth-plane corner scenes
#include "tb_depth_cases.h"

#include <algorithm>
#include <cmath>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "dm_fp32.h"
#include "dm_stages.h"

namespace tb {

namespace {

constexpr uint32_t kSign = 0x80000000u;
constexpr uint32_t kOne = 0x3F800000u;
constexpr uint32_t kHalf = 0x3F000000u;
constexpr uint32_t kInfinity = 0x7F800000u;
constexpr uint32_t kFloatMax = 0x7F7FFFFFu;
constexpr int64_t kPixel = 256;

// 2^e as FP32 bits, e from -126 to 127
constexpr uint32_t pow2(int e) { return uint32_t(e + 127) << 23; }
constexpr uint32_t negative(uint32_t v) { return v | kSign; }

// Positions in 1/256 pixel
struct Point {
  int64_t x = 0;
  int64_t y = 0;
};

Point operator+(Point a, Point b) { return {a.x + b.x, a.y + b.y}; }

Point pixel_centre(int64_t px, int64_t py) { return {kPixel * px + 128, kPixel * py + 128}; }

// Plane and the triangle that should give it: v0 = sample + shift, v1 = v0 + e1, v2 = v0 + e2,
// with the vertex depths read off the plane unless given
struct PlaneCase {
  const char* name = "";
  uint32_t z_ref = 0;
  uint32_t dzdx = 0;
  uint32_t dzdy = 0;
  Point e1{2048, 0};
  Point e2{0, 2048};
  Point shift{0, 0};
  bool given_z = false;
  float z1 = 0.0f;
  float z2 = 0.0f;
  bool exact = true;
  bool nan = false;
};

PlaneCase corner(const char* name, uint32_t z_ref, uint32_t dzdx, uint32_t dzdy,
                 int64_t leg = 2048) {
  PlaneCase k;
  k.name = name;
  k.z_ref = z_ref;
  k.dzdx = dzdx;
  k.dzdy = dzdy;
  k.e1 = {leg, 0};
  k.e2 = {0, leg};
  return k;
}

PlaneCase skewed(const char* name, uint32_t z_ref, uint32_t dzdx, uint32_t dzdy, Point e1,
                 Point e2, Point shift) {
  PlaneCase k = corner(name, z_ref, dzdx, dzdy);
  k.e1 = e1;
  k.e2 = e2;
  k.shift = shift;
  return k;
}

PlaneCase given(const char* name, uint32_t z_ref, uint32_t dzdx, uint32_t dzdy, Point e1, Point e2,
                float z1, float z2) {
  PlaneCase k = skewed(name, z_ref, dzdx, dzdy, e1, e2, {0, 0});
  k.given_z = true;
  k.z1 = z1;
  k.z2 = z2;
  return k;
}

// With e1 to the right (or up and right) and e2 downwards, the tie rule gives v0's sample to the
// triangle, and a shifted v0 leaves the sample inside. Every sum in setup is exact for these
// planes, which check_layout confirms against the model.
std::vector<PlaneCase> directed_cases() {
  std::vector<PlaneCase> cases;

  // Slopes at the bottom of both frames, on a depth of zero so that every contribution shows
  cases.push_back(corner("smallest normal slopes", 0, pow2(-126), negative(pow2(-126))));
  cases.push_back(corner("slopes that setup flushes", 0, 0x00400000u, 0x80400000u));
  cases.push_back(corner("half steps", 0, pow2(-73), pow2(-72) | 0x400000u));
  cases.push_back(
      corner("negative half steps", 0, negative(pow2(-73)), negative(pow2(-72) | 0x400000u)));
  cases.push_back(corner("three quarters of a step", 0, pow2(-73) | 0x400000u,
                         negative(pow2(-73) | 0x400000u)));
  cases.push_back(corner("whole steps", 0, pow2(-72), negative(pow2(-70) | 0x200000u)));
  cases.push_back(corner("last step of a 2^-49 slope", 0, negative(pow2(-49) | 1), pow2(-49)));
  cases.push_back(corner("half a step below 2^-49", 0, pow2(-50) | 0x7FFFFFu,
                         negative(pow2(-50) | 0x7FFFFFu)));
  cases.push_back(corner("depth of one step", pow2(-72), negative(pow2(-80)), pow2(-100)));
  cases.push_back(corner("depth below half a step", pow2(-74), pow2(-72), 0));

  // Depths at zero and below, clamped and not
  cases.push_back(
      corner("negative depth, rising plane", negative(pow2(-40)), pow2(-48), pow2(-47)));
  cases.push_back(corner("negative zero depth", kSign, 0, 0));
  cases.push_back(
      corner("negative zero depth, falling plane", kSign, negative(pow2(-30)), pow2(-30)));

  // Depths at one and above
  cases.push_back(corner("just below one, clamped", 0x3F7FFFFFu, pow2(-35), negative(pow2(-35))));
  cases.push_back(corner("one, rising past one", kOne, negative(pow2(-35)), pow2(-34)));
  cases.push_back(corner("one, clamped", kOne, negative(pow2(-35)), negative(pow2(-34))));
  cases.push_back(corner("above one, falling into range", 0x3F800001u, negative(pow2(-31)),
                         negative(pow2(-26))));
  // The next pixel to the right lands halfway between two FP32 values, and in the skewed pair
  // the sample row sits one unit below v0, so dzdy adds a sticky bit to that tie
  cases.push_back(corner("tie above one", 0x3F800002u, pow2(-32), negative(pow2(-28))));
  cases.push_back(skewed("sticky bit over a tie, even", 0x3F7FFFFCu, pow2(-33), pow2(-43),
                         {1024, 0}, {-1, 1024}, {0, -1}));
  cases.push_back(skewed("sticky bit over a tie, odd", 0x3F7FFFFDu, pow2(-33), pow2(-43),
                         {1024, 0}, {-1, 1024}, {0, -1}));

  // Depths past the saturation of either frame. The covered sample sits where the slope brings
  // the depth test's saturated depth back to zero, and the pixel next to it cancels the
  // interpolator's 2^32 - 2^-72 down to a single step.
  cases.push_back(corner("depth past the depth-test limit", pow2(16), negative(pow2(7)), pow2(7)));
  cases.push_back(
      corner("depth at the interpolator limit", pow2(32), negative(pow2(24)), negative(pow2(7))));
  cases.push_back(corner("negative depth past the interpolator limit", negative(pow2(33)),
                         pow2(24), pow2(7)));

  // Slopes past the saturation of either frame; samples on the diagonal cancel in the depth
  // test, and two rows down the interpolator is left with 2^-64
  cases.push_back(corner("slope at the interpolator limit", 0, pow2(32), negative(pow2(31))));
  cases.push_back(
      corner("negative slope past the interpolator limit", 0, negative(pow2(40)), pow2(31)));
  cases.push_back(given("infinite slope", kHalf, kInfinity, negative(pow2(32)), {1, 0}, {0, 2},
                        dm::bits_f32(kFloatMax), -8589934592.0f));
  PlaneCase nan = given("NaN slope", negative(kFloatMax), kInfinity, dm::fp::kQuietNan, {1, 0},
                        {0, 1}, dm::bits_f32(kFloatMax), 0.5f);
  nan.nan = true;
  cases.push_back(nan);
  cases.push_back(corner("one slope past the depth-test limit", 0x3E800000u, pow2(16),
                         negative(pow2(15))));
  cases.push_back(corner("largest slopes below the depth-test limit", 0, 0x46FFFFFFu, 0xC6FFFFFFu));
  cases.push_back(corner("slopes just past the depth-test limit", 0, 0x47000001u, 0xC7000000u));

  // A clamped sliver of det = 1 whose vertices are two units off the line through v0: a slope
  // of 2^21 - 1 with every vertex depth in [0, 1]
  constexpr int64_t kSliver = int64_t(1) << 20;
  cases.push_back(given("clamped sliver", 0, pow2(1), dm::f32_bits(float(2 * kSliver - 1)),
                        {kSliver, -1}, {1 - kSliver, 1}, 1.0f, 1.0f));

  // D24 = 1 at the sample one unit right of v0 only through the plane's 2^-72 bit, D24 = 0
  // without it, and D24 one step below 2^23 at a depth 2^-49 below one half
  cases.push_back(skewed("D24 step on the last bit", pow2(-25), pow2(-49) | 1, pow2(-60),
                         {4096, -1}, {0, 4096}, {-1, 0}));
  cases.push_back(
      skewed("just below a D24 step", pow2(-25), pow2(-49), 0, {4096, -1}, {0, 4096}, {-1, 0}));
  cases.push_back(skewed("one half less 2^-49", kHalf, negative(pow2(-37)), negative(pow2(-49)),
                         {4096, 0}, {-1, 4096}, {0, -1}));
  cases.push_back(corner("one half", kHalf, pow2(-30), negative(pow2(-30))));
  return cases;
}

// Clip-space z of the plane at offset e from v0
bool plane_z(const PlaneCase& k, Point e, float* z) {
  const double step =
      double(dm::bits_f32(k.dzdx)) * double(e.x) + double(dm::bits_f32(k.dzdy)) * double(e.y);
  if (step == 0.0) {
    *z = dm::bits_f32(k.z_ref);
    return true;
  }
  const double sum = double(dm::bits_f32(k.z_ref)) + step;
  if (!(std::fabs(sum) <= double(dm::bits_f32(kFloatMax)))) return false;
  *z = float(sum);
  return true;
}

// Random planes: depths mostly in [0, 1] so that the anchor sample is covered, slopes of any
// exponent with more weight at the ends of both frames
uint32_t random_slope(Random& random) {
  static const int edges[] = {-126, -100, -73, -72, -50, -49, 14, 15, 16, 31, 32, 33};
  const int exponent = random.chance(0.5)
                           ? edges[random.below(sizeof edges / sizeof edges[0])] +
                                 int(random.range(-1, 1))
                           : int(random.range(-126, 40));
  uint32_t mantissa = uint32_t(random.next() & 0x7FFFFFu);
  if (random.chance(0.25)) mantissa = random.chance(0.5) ? 0 : 0x7FFFFFu;
  if (random.chance(0.05)) return random.chance(0.5) ? 0 : kSign;
  return (random.chance(0.5) ? kSign : 0) | pow2(std::max(exponent, -126)) | mantissa;
}

uint32_t random_depth(Random& random) {
  switch (random.below(7)) {
    case 0:
      return random.chance(0.5) ? 0 : kSign;
    case 1:
      return pow2(-int(random.range(1, 126))) | uint32_t(random.next() & 0x7FFFFFu);
    case 2:
      return kOne - uint32_t(random.range(1, 64));
    case 3:
      return kOne;
    case 4:
      return pow2(-int(random.range(1, 24))) | uint32_t(random.below(8));
    default:
      return dm::f32_bits(float(random.uniform()));
  }
}

// Drawn again until every vertex depth fits FP32
PlaneCase random_case(Random& random) {
  PlaneCase k;
  k.name = "random";
  k.exact = false;
  float z = 0.0f;
  do {
    k.z_ref = random_depth(random);
    k.dzdx = random_slope(random);
    k.dzdy = random_slope(random);
    const int64_t leg = random.chance(0.5) ? int64_t(1) << random.below(12)
                                           : int64_t(random.range(300, 2048));
    k.e1 = {leg, 0};
    k.e2 = {0, leg};
    if (random.chance(0.5)) {
      k.e1.y = -int64_t(random.below(uint32_t(leg / 4 + 1)));
      k.e2.x = int64_t(random.range(-leg / 4, leg / 4));
    }
  } while (!plane_z(k, k.e1, &z) || !plane_z(k, k.e2, &z));
  return k;
}

// Clip-space vertex at a position of a power-of-two area, w = 1
dm::Vertex place(uint32_t index, Point p, uint32_t width, uint32_t height, float z) {
  return vertex_at(index, double(p.x) / kPixel, double(p.y) / kPixel, width, height, z);
}

// Expectations of one triangle
struct Placed {
  std::string name;
  uint16_t draw_id = 0;
  bool exact = false;
  bool nan = false;
  bool must_reach = false;
  uint32_t z_ref = 0;
  uint32_t dzdx = 0;
  uint32_t dzdy = 0;
  Point far_pixel{-1, -1};
  unsigned min_samples = 0;
};

struct Layout {
  std::map<uint32_t, Placed> triangles;
  uint32_t next_index = 0;
};

void add_triangle(Layout& layout, const dm::FeState& fe, uint32_t width, uint32_t height,
                  const Point v[3], const float z[3], const Placed& what,
                  std::vector<dm::Vertex>& out) {
  const uint32_t first = layout.next_index;
  layout.next_index += 3;
  for (unsigned i = 0; i < 3; i++) {
    const dm::Vertex vertex = place(first + i, v[i], width, height, z[i]);
    const dm::TransformedVertex t = dm::transform_vertex(vertex, fe);
    if (!t.snapped || t.X != v[i].x || t.Y != v[i].y) {
      Errors::report("the scene does not reach its case: %s vertex %u lands at (%lld, %lld), "
                     "not (%lld, %lld)",
                     what.name.c_str(), i, (long long)t.X, (long long)t.Y, (long long)v[i].x,
                     (long long)v[i].y);
    }
    out.push_back(vertex);
  }
  layout.triangles[first] = what;
}

// One copy of a plane case
void add_plane_case(Layout& layout, const dm::FeState& fe, uint32_t width, uint32_t height,
                    const PlaneCase& k, Point sample, uint16_t draw_id, bool must_reach,
                    std::vector<dm::Vertex>& out) {
  const Point v0 = sample + k.shift;
  const Point v[3] = {v0, v0 + k.e1, v0 + k.e2};
  float z[3] = {dm::bits_f32(k.z_ref), k.z1, k.z2};
  if (!k.given_z && (!plane_z(k, k.e1, &z[1]) || !plane_z(k, k.e2, &z[2]))) {
    Errors::report("the scene does not reach its case: %s needs a vertex depth beyond FP32",
                   k.name);
    return;
  }
  Placed what;
  what.name = k.name;
  what.draw_id = draw_id;
  what.exact = k.exact;
  what.nan = k.nan;
  what.must_reach = must_reach && !k.nan;
  what.z_ref = dm::fp::flush(k.z_ref);
  what.dzdx = dm::fp::flush(k.dzdx);
  what.dzdy = dm::fp::flush(k.dzdy);
  add_triangle(layout, fe, width, height, v, z, what, out);
}

// Model figures of one triangle
struct Reach {
  uint64_t raster = 0;
  uint64_t survived = 0;
  int64_t max_dx = 0;
  int64_t min_dx = 0;
  int64_t max_dy = 0;
  int64_t min_dy = 0;
  bool far_pixel = false;
  uint64_t groups = 0;
};

template <typename Visit>
void for_each_sample(const std::vector<dm::BlockCoverage>& blocks, bool msaa4, Visit visit) {
  for (const dm::BlockCoverage& block : blocks) {
    for (unsigned q = 0; q < 16; q++) {
      for (unsigned bit = 0; bit < 16; bit++) {
        if (((block.quad[q] >> bit) & 1) == 0) continue;
        const unsigned p = bit / 4;
        const unsigned s = bit % 4;
        const int64_t px = 8 * int64_t(block.block_x) + 2 * (q % 4) + (p & 1);
        const int64_t py = 8 * int64_t(block.block_y) + 2 * (q / 4) + (p >> 1);
        const int64_t sx = kPixel * px + 128 + (msaa4 ? dm::kSampleOffsetX[s] : 0);
        const int64_t sy = kPixel * py + 128 + (msaa4 ? dm::kSampleOffsetY[s] : 0);
        visit(px, py, s, sx, sy);
      }
    }
  }
}

std::map<uint32_t, Reach> reach_of(const dm::RunResult& result, const Layout& layout) {
  std::map<int32_t, uint32_t> first_of;
  std::map<uint32_t, Reach> reach;
  for (size_t n = 0; n < result.triangles.size(); n++) {
    const dm::TriangleResult& triangle = result.triangles[n];
    const auto placed = layout.triangles.find(triangle.id.index[0]);
    if (placed == layout.triangles.end()) continue;
    first_of[int32_t(n)] = placed->first;
    Reach& r = reach[placed->first];
    const bool msaa4 = result.passes.at(triangle.id.pass).state.msaa4;
    const dm::TriangleGeometry& g = triangle.geometry;
    for_each_sample(triangle.raster, msaa4, [&](int64_t px, int64_t py, unsigned, int64_t,
                                                int64_t) {
      r.raster++;
      if (px == placed->second.far_pixel.x && py == placed->second.far_pixel.y) {
        r.far_pixel = true;
      }
    });
    for_each_sample(triangle.blended, msaa4, [&](int64_t, int64_t, unsigned, int64_t sx,
                                                 int64_t sy) {
      const int64_t dx = sx - g.x_ref;
      const int64_t dy = sy - g.y_ref;
      if (r.survived++ == 0) {
        r.max_dx = r.min_dx = dx;
        r.max_dy = r.min_dy = dy;
      }
      r.max_dx = std::max(r.max_dx, dx);
      r.min_dx = std::min(r.min_dx, dx);
      r.max_dy = std::max(r.max_dy, dy);
      r.min_dy = std::min(r.min_dy, dy);
    });
  }
  for (const dm::ExpectedGroup& group : result.groups) {
    const auto first = first_of.find(group.triangle);
    if (first != first_of.end() && group.certain()) reach[first->second].groups++;
  }
  return reach;
}

// Planes out of setup, and groups and samples at the port
void check_layout(const dm::RunResult& result, const Layout& layout, const char* scene) {
  const std::map<uint32_t, Reach> reach = reach_of(result, layout);
  std::map<uint32_t, const dm::TriangleResult*> triangle_of;
  for (const dm::TriangleResult& triangle : result.triangles) {
    triangle_of[triangle.id.index[0]] = &triangle;
  }
  unsigned reached = 0;
  unsigned required = 0;
  for (const auto& [first, what] : layout.triangles) {
    const auto found = triangle_of.find(first);
    if (found == triangle_of.end()) {
      Errors::report("%s: the model sets up no triangle for %s (vertex %u)", scene,
                     what.name.c_str(), first);
      continue;
    }
    const dm::TriangleGeometry& g = found->second->geometry;
    if (what.exact && (g.z_ref != what.z_ref || g.dzdx != what.dzdx || g.dzdy != what.dzdy)) {
      Errors::report("%s does not reach its case: %s (vertex %u) gets the plane 0x%08x 0x%08x "
                     "0x%08x from setup, not 0x%08x 0x%08x 0x%08x",
                     scene, what.name.c_str(), first, g.z_ref, g.dzdx, g.dzdy, what.z_ref,
                     what.dzdx, what.dzdy);
    }
    const auto r = reach.find(first);
    const Reach seen = r == reach.end() ? Reach() : r->second;
    if (what.nan && seen.survived != 0) {
      Errors::report("%s: the model keeps %llu samples of the NaN plane %s", scene,
                     (unsigned long long)seen.survived, what.name.c_str());
    }
    if (!what.must_reach) continue;
    required++;
    if (seen.groups > 0 && seen.survived >= std::max(1u, what.min_samples)) reached++;
    if (seen.groups == 0 || seen.survived < std::max(1u, what.min_samples)) {
      Errors::report("%s does not reach its case: %s (vertex %u) has %llu surviving samples and "
                     "%llu groups at the port",
                     scene, what.name.c_str(), first, (unsigned long long)seen.survived,
                     (unsigned long long)seen.groups);
    }
    if (what.far_pixel.x >= 0 && !seen.far_pixel) {
      Errors::report("%s does not reach its case: %s does not cover pixel (%lld, %lld)", scene,
                     what.name.c_str(), (long long)what.far_pixel.x, (long long)what.far_pixel.y);
    }
  }
  Errors::note("%s: %u of %u triangles that must reach the group port do", scene, reached,
               required);
}

// Stored depth next to the model's D24 of every in-range sample of the given draws: one step
// below, equal or one step above at random, with a random stencil. Each depth test then turns on
// the last bit of the D24 that the block computes.
struct NearDepth {
  uint64_t below = 0;
  uint64_t equal = 0;
  uint64_t above = 0;
};

NearDepth load_near_depth(Random& random, dm::Scene& scene, const std::vector<uint16_t>& draws) {
  dm::Memory probe_memory;
  dm::Model model(probe_memory);
  const dm::RunResult probe = model.run(scene);
  NearDepth counts;
  for (const dm::TriangleResult& triangle : probe.triangles) {
    if (std::find(draws.begin(), draws.end(), triangle.id.draw_id) == draws.end()) continue;
    const dm::PassState& pass = probe.passes.at(triangle.id.pass).state;
    const dm::DepthConfig& depth = pass.depth;
    const dm::TriangleGeometry& g = triangle.geometry;
    const dm::DepthPlane plane =
        dm::depth_plane(g.z_ref, g.dzdx, g.dzdy, g.x_ref, g.y_ref, g.clamp);
    for_each_sample(triangle.raster, pass.msaa4, [&](int64_t px, int64_t py, unsigned s,
                                                     int64_t sx, int64_t sy) {
      uint32_t d24 = 0;
      if (!dm::sample_depth(plane, sx, sy, &d24)) return;
      const uint64_t addr =
          pass.msaa4 ? depth.ms_base + uint64_t(py) * 4 * depth.pitch + uint64_t(px) * 16 + 4 * s
                     : depth.base + uint64_t(py) * depth.pitch + uint64_t(px) * 4;
      int64_t stored = int64_t(d24) + int64_t(random.below(3)) - 1;
      stored = std::min<int64_t>(std::max<int64_t>(stored, 0), 0xFFFFFF);
      if (stored < int64_t(d24)) {
        counts.below++;
      } else if (stored == int64_t(d24)) {
        counts.equal++;
      } else {
        counts.above++;
      }
      scene.memory.write32(addr, (uint32_t(random.below(256)) << 24) | uint32_t(stored));
    });
  }
  return counts;
}

void check_near_depth(const NearDepth& counts, const char* scene) {
  Errors::note("%s: %llu samples tested against a stored D24 one step below, %llu equal, %llu "
               "one step above",
               scene, (unsigned long long)counts.below, (unsigned long long)counts.equal,
               (unsigned long long)counts.above);
  if (counts.below == 0 || counts.equal == 0 || counts.above == 0) {
    Errors::report("%s does not reach its case: a stored D24 next to the incoming one is missing",
                   scene);
  }
}

// Compare function under test, outcome kept in the stencil
dm::DrawState near_state(Random& random, uint32_t width, uint32_t height, uint16_t draw_id,
                         uint8_t func) {
  dm::DrawState s = plain_state(width, height, draw_id);
  s.be.depth_test = true;
  s.be.depth_write = true;
  s.be.depth_func = func;
  s.be.stencil_enable = true;
  dm::StencilFace face;
  face.func = dm::CMP_ALWAYS;
  face.zpass_op = dm::SOP_INCR_WRAP;
  face.zfail_op = dm::SOP_INVERT;
  face.fail_op = dm::SOP_KEEP;
  face.read_mask = 0xFF;
  face.write_mask = 0xFF;
  face.ref_value = uint8_t(random.below(256));
  s.be.stencil_front = face;
  s.be.stencil_back = face;
  return s;
}

dm::DrawState always_state(uint32_t width, uint32_t height, uint16_t draw_id) {
  dm::DrawState s = plain_state(width, height, draw_id);
  s.be.depth_test = true;
  s.be.depth_write = true;
  s.be.depth_func = dm::CMP_ALWAYS;
  return s;
}

const uint8_t kNearFuncs[] = {dm::CMP_LESS,    dm::CMP_LEQUAL,   dm::CMP_EQUAL,
                              dm::CMP_GREATER, dm::CMP_NOTEQUAL, dm::CMP_GEQUAL};
constexpr unsigned kNearFuncCount = sizeof kNearFuncs / sizeof kNearFuncs[0];

// Plane scene: every case eight times in 16x16 cells of one 512x256 pass, with the anchor pixel
// at each parity of x and y (in 4x, at sample 0 to 3) so that the helper pixels of its quad lie
// on either side. The first four copies are drawn with ALWAYS, so every surviving D24 is written.
// The other four meet stored depth one step from the model's and are split over the six other
// compare functions.
struct PlaneScene {
  TestScene test;
  Layout layout;
  NearDepth near;
};

void build_planes(Random& random, bool msaa4, PlaneScene& out) {
  TestScene& t = out.test;
  t.scene.name = msaa4 ? "depth planes 4x" : "depth planes";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  constexpr uint32_t kWidth = 512;
  constexpr uint32_t kHeight = 256;
  constexpr unsigned kColumns = kWidth / 16;
  constexpr unsigned kCells = kColumns * (kHeight / 16);

  std::vector<PlaneCase> cases = directed_cases();
  while (8 * (cases.size() + 1) <= kCells) cases.push_back(random_case(random));

  dm::PassState pass = rgba8_pass(random, 0, kWidth, kHeight);
  pass.msaa4 = msaa4;
  pass.target[0].ms_base = pass.target[0].base + 0x01000000ull;
  add_depth(pass, 0);
  pass.depth.load_op = dm::LOAD_LOAD;
  b.pass_begin(pass);
  const dm::FeState fe = plain_state(kWidth, kHeight, 0).fe;

  constexpr unsigned kDraws = 1 + kNearFuncCount;
  std::vector<std::vector<dm::Vertex>> vertices(kDraws);
  for (size_t c = 0; c < cases.size(); c++) {
    for (unsigned copy = 0; copy < 8; copy++) {
      const unsigned parity = copy % 4;
      const unsigned cell = unsigned(8 * c + copy);
      const int64_t px = 16 * (cell % kColumns) + 4 + (parity & 1);
      const int64_t py = 16 * (cell / kColumns) + 4 + (parity >> 1);
      Point sample = pixel_centre(px, py);
      if (msaa4) sample = sample + Point{dm::kSampleOffsetX[parity], dm::kSampleOffsetY[parity]};
      const unsigned draw = copy < 4 ? 0 : 1 + unsigned(c + parity) % kNearFuncCount;
      add_plane_case(out.layout, fe, kWidth, kHeight, cases[c], sample, uint16_t(1 + draw),
                     draw == 0, vertices[draw]);
    }
  }
  std::vector<uint16_t> near_draws;
  for (unsigned d = 0; d < kDraws; d++) {
    const uint16_t draw_id = uint16_t(1 + d);
    if (d == 0) {
      b.draw_state(always_state(kWidth, kHeight, draw_id));
    } else {
      b.draw_state(near_state(random, kWidth, kHeight, draw_id, kNearFuncs[d - 1]));
      near_draws.push_back(draw_id);
    }
    b.draw(dm::TOPO_TRI_LIST, vertices[d]);
  }
  b.pass_end();
  out.near = load_near_depth(random, t.scene, near_draws);
}

// Far-corner scene: 4096x2048 and 2048x4096, the largest areas the bin banks allow, with v0 at
// the corners of the guard band.
//
// A diagonal wedge runs from v0 along a diagonal of pixel centres to v1, and v2 is one pixel
// right of v1. The tie rule covers the centres on v0-v1, and setup gives dzdx = -dzdy (or
// dzdx = dzdy) exactly, so their depth is z_ref however steep the plane is, while the helper
// pixels next to them see the full slope at offsets up to 2^21.3. A shallow wedge is a thin
// triangle from the guard corner to just past the far corner, in range along its length.
struct CornerScene {
  TestScene test;
  Layout layout;
  NearDepth near;
};

Placed wedge(const char* name, uint16_t draw_id, Point far_pixel, unsigned min_samples) {
  Placed what;
  what.name = name;
  what.draw_id = draw_id;
  what.must_reach = true;
  what.far_pixel = far_pixel;
  what.min_samples = min_samples;
  return what;
}

void add_diagonal(Layout& layout, dm::SceneBuilder& b, uint32_t width, uint32_t height,
                  const Placed& what, Point v0, int sx, int sy, int64_t pixels, float z_ref,
                  float z_far) {
  const Point v1 = v0 + Point{sx * pixels * kPixel, sy * pixels * kPixel};
  const Point v[3] = {v0, v1, v1 + Point{kPixel, 0}};
  const float z[3] = {z_ref, z_ref, z_far};
  std::vector<dm::Vertex> vertices;
  const dm::DrawState state = always_state(width, height, what.draw_id);
  add_triangle(layout, state.fe, width, height, v, z, what, vertices);
  b.draw_state(state);
  b.draw(dm::TOPO_TRI_LIST, vertices);
}

void add_shallow(Random& random, Layout& layout, dm::SceneBuilder& b, uint32_t width,
                 uint32_t height, const Placed& what, Point v0, int sign, const float z[3]) {
  const Point c = pixel_centre(what.far_pixel.x, what.far_pixel.y);
  const Point v[3] = {v0, c + Point{sign * 2 * kPixel, -sign * kPixel},
                      c + Point{-sign * kPixel, sign * 2 * kPixel}};
  std::vector<dm::Vertex> vertices;
  const dm::DrawState state =
      near_state(random, width, height, what.draw_id, kNearFuncs[random.below(kNearFuncCount)]);
  add_triangle(layout, state.fe, width, height, v, z, what, vertices);
  b.draw_state(state);
  b.draw(dm::TOPO_TRI_LIST, vertices);
}

float uniform_in(Random& random, double lo, double hi) {
  return float(lo + (hi - lo) * random.uniform());
}

void build_corners(Random& random, CornerScene& out) {
  TestScene& t = out.test;
  t.scene.name = "depth far corners";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const float float_max = dm::bits_f32(kFloatMax);
  const Point guard_min{-2097152, -2097152};
  const Point guard_max{2097151, 2097151};

  // Only the depth surface is loaded and stored, and only in tiles with geometry
  auto corner_pass = [&](unsigned n, uint32_t width, uint32_t height) {
    dm::PassState pass = rgba8_pass(random, n, width, height);
    pass.target[0].load_op = dm::LOAD_DONT_CARE;
    pass.target[0].store_op = dm::STORE_NONE;
    add_depth(pass, n);
    pass.depth.load_op = dm::LOAD_LOAD;
    b.pass_begin(pass, false);
    for (const dm::SurfaceRange& range : dm::pass_surfaces(pass)) {
      if (range.name == "depth") t.scene.surfaces.push_back(range);
    }
  };

  uint32_t width = 0;
  uint32_t height = 0;
  auto diagonal = [&](const char* name, uint16_t draw_id, Point far_pixel, Point v0, int sx,
                      int sy, int64_t pixels, float z_ref, float z_far) {
    add_diagonal(out.layout, b, width, height, wedge(name, draw_id, far_pixel, 2048), v0, sx, sy,
                 pixels, z_ref, z_far);
  };
  // Clamped wedges keep every vertex depth in [0, 1]; the other puts v0 beyond the far plane
  auto shallow = [&](const char* name, uint16_t draw_id, Point far_pixel, Point v0, int sign,
                     bool clamped) {
    float z[3];
    z[0] = clamped ? uniform_in(random, 0.0, 0.3) : uniform_in(random, 1.5, 2.0);
    for (unsigned i = 1; i < 3; i++) {
      z[i] = clamped ? uniform_in(random, 0.6, 1.0) : uniform_in(random, 0.1, 0.4);
    }
    add_shallow(random, out.layout, b, width, height, wedge(name, draw_id, far_pixel, 300), v0,
                sign, z);
  };

  width = 4096;
  height = 2048;
  corner_pass(0, width, height);
  diagonal("diagonal +x +y, infinite slopes", 1, {4095, 2047}, pixel_centre(-6144, -8192), 1, 1,
           10240, 1.0f, float_max);
  diagonal("diagonal -x -y, slopes of 2^32", 2, {0, 0}, pixel_centre(8191, 8191), -1, -1, 8192,
           0.0f, -1099511627776.0f);
  diagonal("diagonal -x +y, slopes of 2^12", 3, {0, 2047}, pixel_centre(8191, -6144), -1, 1, 8192,
           0.5f, 1048576.5f);
  diagonal("diagonal +x -y, clamped", 4, {2047, 0}, pixel_centre(-6144, 8191), 1, -1, 8192,
           dm::bits_f32(0x3F7FFFFFu), dm::bits_f32(0x3F7FFFFFu) - 0.00390625f);
  shallow("shallow +x +y, clamped", 5, {4095, 2047}, guard_min, 1, true);
  shallow("shallow -x -y, not clamped", 6, {0, 0}, guard_max, -1, false);
  b.pass_end();

  width = 2048;
  height = 4096;
  corner_pass(1, width, height);
  diagonal("tall diagonal +x +y, infinite slopes", 11, {2047, 4095}, pixel_centre(-8192, -6144),
           1, 1, 10240, dm::bits_f32(pow2(-24)), -float_max);
  shallow("tall shallow +x +y, clamped", 12, {2047, 4095}, guard_min, 1, true);
  b.pass_end();

  out.near = load_near_depth(random, t.scene, {5, 6, 12});
}

void report_offsets(const dm::RunResult& result, const Layout& layout, const char* scene) {
  const std::map<uint32_t, Reach> reach = reach_of(result, layout);
  for (const auto& [first, what] : layout.triangles) {
    const auto r = reach.find(first);
    if (r == reach.end()) continue;
    const Reach& seen = r->second;
    Errors::note("%s: %s: %llu samples rasterized, %llu survive in %llu groups, offsets from v0 "
                 "dx %lld to %lld, dy %lld to %lld",
                 scene, what.name.c_str(), (unsigned long long)seen.raster,
                 (unsigned long long)seen.survived, (unsigned long long)seen.groups,
                 (long long)seen.min_dx, (long long)seen.max_dx, (long long)seen.min_dy,
                 (long long)seen.max_dy);
  }
}

void run_depth_scene(Env& env, TestScene& test, const std::function<void(SceneRun&)>& judge) {
  const unsigned before = Errors::count();
  env.reset(8, true);
  SceneRun run(env, test.scene, test.options);
  run.run();
  print_stats(run);
  judge(run);
  Errors::note("scene %s: %u errors", test.scene.name.c_str(), Errors::count() - before);
}

}  // namespace

void test_depth_extremes(Context& c) {
  Env env(c.argc, c.argv, c.config);

  for (int msaa4 = 0; msaa4 < 2; msaa4++) {
    PlaneScene planes;
    build_planes(c.random, msaa4 != 0, planes);
    const std::string name = planes.test.scene.name;
    check_near_depth(planes.near, name.c_str());
    run_depth_scene(env, planes.test, [&](SceneRun& run) {
      check_layout(run.expected(), planes.layout, name.c_str());
    });
  }

  CornerScene corners;
  build_corners(c.random, corners);
  const std::string name = corners.test.scene.name;
  check_near_depth(corners.near, name.c_str());
  run_depth_scene(env, corners.test, [&](SceneRun& run) {
    check_layout(run.expected(), corners.layout, name.c_str());
    report_offsets(run.expected(), corners.layout, name.c_str());
  });
}

}  // namespace tb
