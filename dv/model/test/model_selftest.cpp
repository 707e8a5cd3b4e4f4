// Directed checks of the reference model against hand-computed values
#include <cmath>
#include <cstdio>
#include <cstring>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "dm_fp32.h"
#include "dm_model.h"
#include "dm_shader.h"
#include "dm_stages.h"

using namespace dm;

static int failures = 0;
static int checks = 0;

#define CHECK(cond, ...)                                \
  do {                                                  \
    checks++;                                           \
    if (!(cond)) {                                      \
      failures++;                                       \
      std::printf("FAIL %s:%d: ", __FILE__, __LINE__);  \
      std::printf(__VA_ARGS__);                         \
      std::printf("\n");                                \
    }                                                   \
  } while (0)

// Scene helpers

static PassState basic_pass(uint32_t width, uint32_t height) {
  PassState p;
  p.width = width;
  p.height = height;
  p.tile_size = TILE_32X32;
  p.tile_order = ORDER_ROW_MAJOR;
  const uint64_t bins = uint64_t((width + 31) / 32) * ((height + 31) / 32);
  p.ring_base = 0x40000000;
  p.ring_size = uint32_t(((bins + 7) / 8 * 64 + 192 + 64 * bins + 4095) / 64 * 64) + 65536;
  p.target[0].enable = true;
  p.target[0].format = FMT_RGBA8;
  p.target[0].load_op = LOAD_CLEAR;
  p.target[0].store_op = STORE_RESOLVE;
  p.target[0].base = 0x10000000;
  p.target[0].pitch = (width * 4 + 63) / 64 * 64;
  p.target[0].clear_color = 0x11223344;
  return p;
}

static DrawState basic_state(uint32_t width, uint32_t height, uint16_t draw_id) {
  DrawState s;
  s.fe = viewport_state(width, height);
  s.be.draw_id = draw_id;
  s.be.blend[0].write_mask = 0xF;
  return s;
}

// Vertex at pixel position (x, y) of a width x height viewport, y down
static Vertex at_pixel(uint32_t index, double x, double y, uint32_t width, uint32_t height,
                       float z = 0.5f, float w = 1.0f) {
  Vertex v;
  v.index = index;
  v.x = float((x - width / 2.0) / (width / 2.0)) * w;
  v.y = float((height / 2.0 - y) / (height / 2.0)) * w;
  v.z = z;
  v.w = w;
  return v;
}

static uint8_t unorm8(uint16_t half) {
  const float c = fp::half_to_float(half);
  const double clamped = std::isnan(c) ? 0.0 : std::min(std::max(double(c), 0.0), 1.0);
  return uint8_t(std::floor(clamped * 255.0 + 0.5));
}

static uint32_t rgba8_of(uint64_t color) {
  uint32_t out = 0;
  for (unsigned c = 0; c < 4; c++) out |= uint32_t(unorm8(uint16_t(color >> (16 * c)))) << (8 * c);
  return out;
}

static unsigned popcount16(uint16_t x) { return unsigned(__builtin_popcount(x)); }

// Samples covered per (pixel, sample) over every triangle of the run
static std::map<uint64_t, unsigned> coverage_counts(const RunResult& r) {
  std::map<uint64_t, unsigned> counts;
  for (const TriangleResult& t : r.triangles) {
    for (const BlockCoverage& b : t.raster) {
      for (unsigned q = 0; q < 16; q++) {
        for (unsigned bit = 0; bit < 16; bit++) {
          if (((b.quad[q] >> bit) & 1) == 0) continue;
          const uint64_t px = 8u * b.block_x + 2 * (q % 4) + ((bit / 4) & 1);
          const uint64_t py = 8u * b.block_y + 2 * (q / 4) + ((bit / 4) >> 1);
          counts[(py << 32) | (px << 4) | (bit % 4)]++;
        }
      }
    }
  }
  return counts;
}

static std::set<std::pair<int, int>> covered_pixels(const TriangleResult& t) {
  std::set<std::pair<int, int>> pixels;
  for (const BlockCoverage& b : t.raster) {
    for (unsigned q = 0; q < 16; q++) {
      for (unsigned p = 0; p < 4; p++) {
        if ((b.quad[q] >> (4 * p)) & 0xF) {
          pixels.insert({8 * b.block_x + 2 * int(q % 4) + int(p & 1),
                         8 * b.block_y + 2 * int(q / 4) + int(p >> 1)});
        }
      }
    }
  }
  return pixels;
}

// FP32 rules of the arithmetic section

static void test_fp32() {
  // (2 - 2^-23) * 2^-127 rounds up to the smallest normal, 1.5 * 2^-127 flushes to +0
  const uint32_t two_minus = 0x3FFFFFFFu;
  const uint32_t tiny = fp::from_float(std::ldexp(1.0f, -127));  // subnormal operand reads as 0
  // 2^-127 as an operand is subnormal and reads as zero, so the products are built from normals
  CHECK(fp::mul(two_minus, 0x3F000000u /* 0.5 */) == 0x3F7FFFFFu, "(2 - 2^-23) * 0.5");
  CHECK(fp::mul(0x3FFFFFFFu, 0x00000000u | (1u << 23) /* 2^-126 */) == 0x00FFFFFFu,
        "(2 - 2^-23) * 2^-126 is normal");
  // (2 - 2^-23) * 2^-127 = (2 - 2^-23) * 2^-63 * 2^-64
  CHECK(fp::mul(fp::mul(two_minus, fp::from_float(std::ldexp(1.0f, -63))),
                fp::from_float(std::ldexp(1.0f, -64))) == 0x00800000u,
        "(2 - 2^-23) * 2^-127 gives 0x00800000, got 0x%08x",
        fp::mul(fp::mul(two_minus, fp::from_float(std::ldexp(1.0f, -63))),
                fp::from_float(std::ldexp(1.0f, -64))));
  CHECK(fp::mul(fp::from_float(1.5f * std::ldexp(1.0f, -63)), fp::from_float(std::ldexp(1.0f, -64))) ==
            0,
        "1.5 * 2^-127 gives +0");
  CHECK(fp::mul(tiny, 0x3F800000u) == 0, "subnormal input reads as zero");
  CHECK(fp::add(0x80000000u, 0x80000000u) == 0x80000000u, "(-0) + (-0)");
  CHECK(fp::add(0x3F800000u, 0xBF800000u) == 0, "exact cancellation gives +0");
  CHECK(fp::mul(0, 0x7F800000u) == fp::kQuietNan, "0 * Inf");
  CHECK(fp::add(0x7F800000u, 0xFF800000u) == fp::kQuietNan, "Inf - Inf");
  CHECK(fp::add(0xFFC12345u, 0x3F800000u) == fp::kQuietNan, "NaN is canonical");
  CHECK(fp::recip(fp::from_float(std::ldexp(1.0f, 127))) == 0, "1/2^127 = +0");
  CHECK(fp::recip(0x80000000u) == 0xFF800000u, "1/-0");
  CHECK(fp::recip(0x00000001u) == 0x7F800000u, "1/subnormal");
  CHECK(fp::recip(0x3F800000u) == 0x3F800000u, "1/1");
  CHECK(fp::recip(0x40400000u) == 0x3EAAAAABu, "1/3 = 0x%08x", fp::recip(0x40400000u));
  CHECK(fp::recip(fp::from_float(std::ldexp(1.0f, 126))) == 0x00800000u, "1/2^126");

  // Reciprocal against a double division, which is also correctly rounded after one rounding
  uint64_t state = 12345;
  int mismatches = 0;
  for (int k = 0; k < 200000; k++) {
    state = state * 6364136223846793005ull + 1442695040888963407ull;
    const uint32_t a = uint32_t(state >> 32) & 0x7FFFFFFFu;
    if (!fp::is_normal(a)) continue;
    const float expected = float(1.0 / double(fp::to_float(a)));
    uint32_t bits = fp::from_float(expected);
    if (fp::is_subnormal(bits)) bits = 0;
    if (fp::recip(a) != bits) mismatches++;
  }
  CHECK(mismatches == 0, "reciprocal differs from the double reference %d times", mismatches);

  // Integer conversion rounds once (double rounding would give 2^60)
  const __int128 value = (static_cast<__int128>(1) << 60) + (int64_t(1) << 36) + 1;
  CHECK(fp::from_int(value) == 0x5D800001u, "from_int RNE: 0x%08x", fp::from_int(value));
  CHECK(fp::from_int(-3) == 0xC0400000u, "from_int(-3)");

  // FP16
  CHECK(fp::float_to_half(0.75f) == 0x3A00, "half 0.75");
  CHECK(fp::float_to_half(65520.0f) == 0x7C00, "half overflow rounds to Inf");
  CHECK(fp::float_to_half(std::ldexp(1.0f, -25)) == 0x0000, "2^-25 ties to even zero");
  CHECK(fp::float_to_half(std::ldexp(1.5f, -25)) == 0x0001, "1.5 * 2^-25 rounds up");
  CHECK(fp::half_to_float(0x0001) == std::ldexp(1.0f, -24), "smallest half subnormal");
}

// Packing against the field table of the command section

static void test_packing() {
  PassState p;
  p.width = 0x1ABC;
  p.height = 0x0DEF;
  p.ring_size = 0x80000040;
  p.target[1].ms_base = 0xFFFFFFFFC0ull;
  const auto words = p.pack();
  const BitString bits(words.data(), words.size());
  CHECK(bits.get(12, 13) == 0x1ABC, "width at bit 12");
  CHECK(bits.get(25, 13) == 0x0DEF, "height at bit 25");
  CHECK(bits.get(78, 32) == 0x80000040, "ring_size at bit 78");
  CHECK(bits.get(250 + 176 + 136, 40) == 0xFFFFFFFFC0ull, "target 1 ms_base");
  CHECK(bits.get(954, 10) == 0, "bits above the struct are zero");
  const PassState back = PassState::unpack(words.data());
  CHECK(back.pack() == words, "pass round trip");

  DrawState s;
  s.be.draw_id = 0xBEEF;
  s.be.blend[3].enable = true;
  s.be.blend_constant = 0x0123456789ABCDEFull;
  s.be.stencil_back.func = 5;
  const auto state_words = s.pack();
  const BitString sb(state_words.data(), state_words.size());
  CHECK(sb.get(142, 16) == 0xBEEF, "draw_id at 157:142");
  CHECK(sb.get(243 + 90 + 29, 1) == 1, "blend[3].enable");
  CHECK(sb.get(363, 64) == 0x0123456789ABCDEFull, "blend_constant at 426:363");
  CHECK(sb.get(204 + 36, 3) == 5, "stencil_back.func");
  CHECK(DrawState::unpack(state_words.data()).be == s.be, "draw state round trip");

  ScreenRecord r;
  r.vx[1] = -5;
  r.vy[2] = 0x7FFFFF;
  r.state_line = 0x3FFFFFF;
  r.kind = REC_SCREEN;
  r.front_facing = true;
  const auto line = r.pack();
  CHECK(line[3] == 0xFB && line[4] == 0xFF && line[5] == 0xFF, "vx[1] = -5 in bits 47:24");
  CHECK(ScreenRecord::unpack(line.data()) == r, "record round trip");
  CHECK(((line[460 / 8] >> (460 % 8)) & 1) == 1, "front_facing at bit 460");
}

// A full-screen quad of two triangles in one 32x32 tile: every pixel exactly once, the diagonal
// to the triangle whose diagonal edge has a > 0

static void test_full_screen_quad() {
  const uint32_t size = 32;
  Scene scene;
  SceneBuilder b(scene);
  const PassState pass = basic_pass(size, size);
  b.pass_begin(pass);
  b.draw_state(basic_state(size, size, 7));
  const Vertex v0 = at_pixel(0, 0, 0, size, size);
  const Vertex v1 = at_pixel(1, 32, 0, size, size);
  const Vertex v2 = at_pixel(2, 32, 32, size, size);
  const Vertex v3 = at_pixel(3, 0, 32, size, size);
  b.draw(TOPO_TRI_LIST, {v0, v1, v2, v0, v2, v3});
  b.pass_end();

  Memory mem;
  Model model(mem);
  const RunResult r = model.run(scene);
  CHECK(r.cmd_error == CMD_ERR_NONE && r.cfg_error == CFG_ERR_NONE, "no errors");
  CHECK(r.triangles.size() == 2, "two triangles set up");
  CHECK(r.counters[CNT_TRI_IN] == 2 && r.counters[CNT_TRI_BINNED] == 2, "triangle counters");
  CHECK(r.counters[CNT_BIN_HITS] == 2 && r.counters[CNT_TILES] == 1, "one bin, one tile");
  CHECK(r.counters[CNT_PASSES] == 1 && r.counters[CNT_PARTIAL] == 0, "pass counters");
  if (r.triangles.size() != 2) return;

  const auto upper = covered_pixels(r.triangles[0]);
  const auto lower = covered_pixels(r.triangles[1]);
  CHECK(upper.size() == 528, "first triangle covers px >= py: %zu", upper.size());
  CHECK(lower.size() == 496, "second triangle covers px < py: %zu", lower.size());
  bool split_ok = true;
  for (const auto& [x, y] : upper) split_ok &= x >= y;
  for (const auto& [x, y] : lower) split_ok &= x < y;
  CHECK(split_ok, "diagonal split");

  // Blending disabled: each pixel holds its triangle's converted colour
  int wrong = 0;
  for (uint32_t y = 0; y < size; y++) {
    for (uint32_t x = 0; x < size; x++) {
      const uint32_t idx_upper[3] = {0, 1, 2};
      const uint32_t idx_lower[3] = {0, 2, 3};
      const uint64_t color = shade_color(7, x >= y ? idx_upper : idx_lower, x, y, 0);
      const uint32_t seen = mem.read32(pass.target[0].base + y * pass.target[0].pitch + 4 * x);
      if (seen != rgba8_of(color)) wrong++;
    }
  }
  CHECK(wrong == 0, "%d pixels differ from the converted shader colour", wrong);

  // Groups: every 8x8 block fully covered by the pair has each quad in one triangle or split
  CHECK(r.counters[CNT_GROUPS] == r.counters_max[CNT_GROUPS], "group count is exact");

  // The ring decodes to the model's own lists
  JobLists decoded;
  std::string error;
  CHECK(decode_lists(mem, pass, &decoded, &error), "decode: %s", error.c_str());
  std::string diff;
  CHECK(r.passes.size() == 1 && r.passes[0].jobs.size() == 1, "one job");
  if (r.passes.size() == 1 && r.passes[0].jobs.size() == 1) {
    CHECK(compare_lists(r.passes[0].jobs[0], decoded, &diff), "lists: %s", diff.c_str());
    const BinList& bin = r.passes[0].jobs[0].bins[0];
    CHECK(bin.entries.size() == 2 && bin.entries[0].triangle == 0 && bin.entries[1].triangle == 1,
          "bin lists both triangles in order");
    // Allocation: headers (one line), state record at 64, records at 128 and 192, chunk at 192?
    CHECK(bin.header.head_chunk == 192, "chunk after state and first record: 0x%x",
          bin.header.head_chunk);
    CHECK(bin.entries.size() == 2 && bin.entries[0].record_line == 2 &&
              bin.entries[1].record_line == 4,
          "record lines 2 and 4");
  }
}

// The top-left rule on a triangle whose edges run through pixel centres

static void test_top_left() {
  const uint32_t size = 32;
  Scene scene;
  SceneBuilder b(scene);
  PassState pass = basic_pass(size, size);
  b.pass_begin(pass);
  b.draw_state(basic_state(size, size, 1));
  const Vertex a = at_pixel(0, 0.5, 0.5, size, size);
  const Vertex c = at_pixel(1, 4.5, 0.5, size, size);
  const Vertex d = at_pixel(2, 0.5, 4.5, size, size);
  const Vertex e = at_pixel(3, 4.5, 4.5, size, size);
  b.draw(TOPO_TRI_LIST, {a, c, d, d, c, e, a, d, c});
  b.pass_end();
  Memory mem;
  Model model(mem);
  const RunResult r = model.run(scene);
  CHECK(r.triangles.size() == 3, "three triangles");
  if (r.triangles.size() != 3) return;

  // Top and left edges are in, the diagonal is a right edge: px + py < 4
  const auto first = covered_pixels(r.triangles[0]);
  std::set<std::pair<int, int>> expected;
  for (int y = 0; y < 4; y++) {
    for (int x = 0; x < 4; x++) {
      if (x + y < 4) expected.insert({x, y});
    }
  }
  CHECK(first == expected, "top-left triangle covers 10 pixels, got %zu", first.size());

  // The other half takes the diagonal (its top-left edge) but not x = 4.5 or y = 4.5
  const auto second = covered_pixels(r.triangles[1]);
  std::set<std::pair<int, int>> expected_second;
  for (int y = 0; y < 4; y++) {
    for (int x = 0; x < 4; x++) {
      if (x + y >= 4) expected_second.insert({x, y});
    }
  }
  CHECK(second == expected_second, "bottom-right triangle covers 6 pixels, got %zu",
        second.size());

  // Reversed winding covers the same pixels
  const auto reversed = covered_pixels(r.triangles[2]);
  CHECK(reversed == expected, "reversed winding covers the same pixels");
}

// Shared edges: a jittered grid mesh over the render area covers every sample exactly once

static void test_shared_edges(bool msaa4, uint8_t tile_size, uint8_t order) {
  const uint32_t width = 100;
  const uint32_t height = 70;
  Scene scene;
  SceneBuilder b(scene);
  PassState pass = basic_pass(width, height);
  pass.msaa4 = msaa4;
  pass.tile_size = tile_size;
  pass.tile_order = order;
  pass.target[0].ms_base = 0x20000000;
  pass.target[0].store_op = msaa4 ? STORE_BOTH : STORE_RESOLVE;
  b.pass_begin(pass);
  b.draw_state(basic_state(width, height, 3));

  // Grid of 9 x 7 vertices, interior ones jittered in 1/256-pixel steps
  const int nx = 9;
  const int ny = 7;
  std::vector<Vertex> grid;
  uint64_t seed = 99;
  for (int j = 0; j < ny; j++) {
    for (int i = 0; i < nx; i++) {
      double x = double(width) * i / (nx - 1);
      double y = double(height) * j / (ny - 1);
      if (i > 0 && i < nx - 1 && j > 0 && j < ny - 1) {
        seed = seed * 6364136223846793005ull + 1;
        x += double(int(seed >> 40) % 1000) / 256.0;
        y += double(int(seed >> 20) % 1000) / 256.0;
      }
      grid.push_back(at_pixel(uint32_t(j * nx + i), x, y, width, height));
    }
  }
  // Mesh corners outside the area by a pixel so that the border samples are inside it
  for (Vertex& v : grid) {
    v.x *= 1.02f;
    v.y *= 1.02f;
  }
  std::vector<Vertex> list;
  for (int j = 0; j + 1 < ny; j++) {
    for (int i = 0; i + 1 < nx; i++) {
      const Vertex& p00 = grid[j * nx + i];
      const Vertex& p10 = grid[j * nx + i + 1];
      const Vertex& p01 = grid[(j + 1) * nx + i];
      const Vertex& p11 = grid[(j + 1) * nx + i + 1];
      // Alternate the diagonal and the winding
      if ((i + j) % 2) {
        list.insert(list.end(), {p00, p10, p11, p00, p11, p01});
      } else {
        list.insert(list.end(), {p10, p00, p01, p10, p01, p11});
      }
    }
  }
  b.draw(TOPO_TRI_LIST, list);
  b.pass_end();

  Memory mem;
  Model model(mem);
  const RunResult r = model.run(scene);
  const auto counts = coverage_counts(r);
  const uint64_t samples = uint64_t(width) * height * (msaa4 ? 4 : 1);
  unsigned twice = 0;
  for (const auto& [key, n] : counts) twice += n != 1;
  CHECK(counts.size() == samples && twice == 0,
        "mesh (msaa4 %d, tile %d, order %d): %zu of %llu samples covered, %u more than once",
        msaa4, tile_size, order, counts.size(), static_cast<unsigned long long>(samples), twice);
  CHECK(r.counters[CNT_TRI_IN] == 96, "96 triangles");
}

// Random triangles: the rasterized samples are exactly those inside the triangle and the area,
// so the bins that list a triangle hold every sample it covers

static void test_random_coverage(bool msaa4, uint8_t tile_size) {
  const uint32_t width = 150;
  const uint32_t height = 90;
  Scene scene;
  SceneBuilder b(scene);
  PassState pass = basic_pass(width, height);
  pass.msaa4 = msaa4;
  pass.tile_size = tile_size;
  pass.target[0].ms_base = 0x20000000;
  b.pass_begin(pass);
  b.draw_state(basic_state(width, height, 5));
  std::vector<Vertex> list;
  uint64_t seed = 4242 + tile_size;
  for (int t = 0; t < 60; t++) {
    for (int k = 0; k < 3; k++) {
      seed = seed * 6364136223846793005ull + 1442695040888963407ull;
      // Mostly small triangles, some reaching past the area
      const double x = double((seed >> 33) % ((width + 40) * 256)) / 256.0 - 20;
      const double y = double((seed >> 13) % ((height + 40) * 256)) / 256.0 - 20;
      list.push_back(at_pixel(uint32_t(list.size()), x, y, width, height));
    }
  }
  b.draw(TOPO_TRI_LIST, list);
  b.pass_end();
  Memory mem;
  Model model(mem);
  const RunResult r = model.run(scene);

  int wrong = 0;
  for (const TriangleResult& t : r.triangles) {
    std::set<uint64_t> expected;
    for (int64_t py = 0; py < height; py++) {
      for (int64_t px = 0; px < width; px++) {
        for (unsigned s = 0; s < (msaa4 ? 4u : 1u); s++) {
          const int64_t sx = 256 * px + 128 + (msaa4 ? kSampleOffsetX[s] : 0);
          const int64_t sy = 256 * py + 128 + (msaa4 ? kSampleOffsetY[s] : 0);
          if (t.geometry.inside(sx, sy)) expected.insert(uint64_t(py) << 32 | uint64_t(px) << 4 | s);
        }
      }
    }
    std::set<uint64_t> seen;
    for (const BlockCoverage& blk : t.raster) {
      for (unsigned q = 0; q < 16; q++) {
        for (unsigned bit = 0; bit < 16; bit++) {
          if (((blk.quad[q] >> bit) & 1) == 0) continue;
          const uint64_t px = 8u * blk.block_x + 2 * (q % 4) + ((bit / 4) & 1);
          const uint64_t py = 8u * blk.block_y + 2 * (q / 4) + ((bit / 4) >> 1);
          seen.insert(py << 32 | px << 4 | (bit % 4));
        }
      }
    }
    if (seen != expected) wrong++;
  }
  CHECK(wrong == 0 && r.triangles.size() > 30, "%d of %zu triangles rasterize differently", wrong,
        r.triangles.size());
}

// A known blend: the RGBA8 example of the blend section, and FP16 and RGB10A2 cases

static void test_blend() {
  BlendTarget blend;
  blend.enable = true;
  blend.src_rgb = BF_SRC_ALPHA;
  blend.dst_rgb = BF_ONE_MINUS_SRC_ALPHA;
  blend.src_alpha = BF_ONE;
  blend.dst_alpha = BF_ZERO;
  blend.write_mask = 0xF;
  // Source R = 200/255 and A = 128/255 as FP16 quantize back to 200 and 128
  const uint64_t source = uint64_t(fp::float_to_half(200.0f / 255.0f)) |
                          (uint64_t(fp::float_to_half(128.0f / 255.0f)) << 48);
  const uint64_t stored = 100;
  const uint64_t out = blend_color(FMT_RGBA8, blend, 0, source, stored);
  CHECK((out & 0xFF) == 150, "RGBA8 example: R = %llu", static_cast<unsigned long long>(out & 0xFF));
  CHECK(((out >> 24) & 0xFF) == 128, "alpha takes the source");

  // Write mask keeps G, B and A
  blend.write_mask = 0x1;
  const uint64_t masked = blend_color(FMT_RGBA8, blend, 0, source, 0xAABBCC64);
  CHECK(masked == 0xAABBCC96, "write mask R only: 0x%08llx", static_cast<unsigned long long>(masked));

  // FP16: 0.5 * 1 + 0.25 * 1 = 0.75
  BlendTarget add;
  add.enable = true;
  add.src_rgb = add.dst_rgb = add.src_alpha = add.dst_alpha = BF_ONE;
  add.write_mask = 0xF;
  const uint64_t half_out = blend_color(FMT_RGBA16F, add, 0, 0x3800, 0x3400);
  CHECK((half_out & 0xFFFF) == 0x3A00, "FP16 add: 0x%04llx",
        static_cast<unsigned long long>(half_out & 0xFFFF));
  // Inf - Inf is NaN, stored as 0x7E00
  BlendTarget sub = add;
  sub.eq_rgb = BEQ_SUBTRACT;
  const uint64_t nan_out = blend_color(FMT_RGBA16F, sub, 0, 0x7C00, 0x7C00);
  CHECK((nan_out & 0xFFFF) == 0x7E00, "FP16 NaN result");

  // RGB10A2: D alpha 2 of 3 is 682 of 1023; R = S * Da + D * 0 with S = 1023 gives 682
  BlendTarget dst_alpha;
  dst_alpha.enable = true;
  dst_alpha.src_rgb = BF_DST_ALPHA;
  dst_alpha.dst_rgb = BF_ZERO;
  dst_alpha.src_alpha = BF_ONE;
  dst_alpha.dst_alpha = BF_ZERO;
  dst_alpha.write_mask = 0xF;
  const uint64_t ten = blend_color(FMT_RGB10A2, dst_alpha, 0, 0x3C00, uint64_t(2) << 30);
  CHECK((ten & 0x3FF) == 682, "RGB10A2 D alpha: %llu", static_cast<unsigned long long>(ten & 0x3FF));

  // Resolve: floor((U0 + U1 + U2 + U3 + 2) / 4)
  const uint64_t samples[4] = {1, 2, 2, 2};
  CHECK((resolve_color(FMT_RGBA8, samples) & 0xFF) == 2, "resolve rounds 7/4 to 2");
  CHECK(resolve_clear(FMT_RGBA16F, 0x7E017E017E017E01ull) == 0x7E007E007E007E00ull,
        "a NaN clear resolves to 0x7E00");

  // End to end: blending into the clear colour with a constant factor
  const uint32_t size = 32;
  Scene scene;
  SceneBuilder b(scene);
  PassState pass = basic_pass(size, size);
  pass.target[0].clear_color = 0x80402010;
  b.pass_begin(pass);
  DrawState state = basic_state(size, size, 9);
  state.be.blend[0].enable = true;
  state.be.blend[0].src_rgb = BF_ZERO;
  state.be.blend[0].dst_rgb = BF_CONSTANT_COLOR;
  state.be.blend[0].src_alpha = BF_ZERO;
  state.be.blend[0].dst_alpha = BF_ONE;
  state.be.blend_constant = 0x3800;  // R factor 0.5 -> 128 of 255, G, B factor 0
  b.draw_state(state);
  b.draw(TOPO_TRI_LIST, {at_pixel(0, 0, 0, size, size), at_pixel(1, 64, 0, size, size),
                         at_pixel(2, 0, 64, size, size)});
  b.pass_end();
  Memory mem;
  Model model(mem);
  model.run(scene);
  // R = floor((2 * 0x10 * 128 + 255) / 510) = 8, G = B = 0, A kept
  const uint32_t pixel = mem.read32(pass.target[0].base + 5 * pass.target[0].pitch + 4 * 5);
  CHECK(pixel == 0x80000008u, "constant blend of the clear colour: 0x%08x", pixel);
}

// Depth: the D24 example of the pixel section and a constant-depth triangle

static void test_depth() {
  ScreenRecord record;
  record.z_ref = fp::from_float(0.5f);
  record.dzdx = fp::from_float(std::ldexp(1.0f, -12));
  record.dzdy = 0;
  const DepthPlane plane = depth_plane(record);
  uint32_t d24 = 0;
  CHECK(sample_depth(plane, 256 * 3 + 128, 128, &d24) && d24 == 12058623, "D24 example: %u", d24);
  CHECK(sample_depth(plane, 0, 0, &d24) && d24 == 8388608, "D24 of 0.5: %u", d24);
  record.z_ref = fp::from_float(1.0f);
  record.dzdx = 0;
  CHECK(sample_depth(depth_plane(record), 0, 0, &d24) && d24 == 0xFFFFFF, "Z = 1 gives 0xFFFFFF");
  record.z_ref = fp::from_float(1.0000001f);
  CHECK(!sample_depth(depth_plane(record), 0, 0, &d24), "Z above one without clamp is removed");
  record.clamp = true;
  CHECK(sample_depth(depth_plane(record), 0, 0, &d24) && d24 == 0xFFFFFF, "clamped to one");
  record.dzdx = fp::kQuietNan;
  CHECK(!sample_depth(depth_plane(record), 0, 0, &d24), "NaN plane removes the sample");

  // The group port shows the same example as FP32
  TriangleGeometry g;
  g.z_ref = fp::from_float(0.5f);
  g.dzdx = fp::from_float(std::ldexp(1.0f, -12));
  CHECK(group_depth(g, 3, 0) == fp::from_float(0.71875f), "group depth 0x%08x", group_depth(g, 3, 0));
  g.clamp = true;
  g.dzdx = fp::from_float(1.0f);
  CHECK(group_depth(g, 3, 0) == fp::kOne, "group depth clamps to one");

  // The two conversions part: z_ref = 2^16 saturates to 2^15 for the test only, so with
  // dzdx = -1/2 and sx - x_ref = 65535 the test sees 0.5 and the group port 32768.5
  const uint32_t big = fp::from_float(65536.0f);
  const uint32_t half_down = fp::from_float(-0.5f);
  CHECK(sample_depth(depth_plane(big, half_down, 0, 128 - 65535, 0, false), 128, 128, &d24) &&
            d24 == 8388608,
        "saturated test depth %u", d24);
  TriangleGeometry wide;
  wide.z_ref = big;
  wide.dzdx = half_down;
  wide.x_ref = 128 - 65535;
  CHECK(group_depth(wide, 0, 0) == 0x47000080u, "unsaturated group depth 0x%08x",
        group_depth(wide, 0, 0));

  // Below 2^-49 the group port truncates: (1 + 3 * 2^-23) * 2^-50 keeps 2^-50 + 2^-72
  TriangleGeometry tiny;
  tiny.dzdx = 0x26800003u;
  tiny.x_ref = 127;
  CHECK(group_depth(tiny, 0, 0) == 0x26800002u, "truncated group depth 0x%08x",
        group_depth(tiny, 0, 0));
  tiny.dzdx = 0xA6800003u;
  CHECK(group_depth(tiny, 0, 0) == 0xA6800002u, "truncated toward zero 0x%08x",
        group_depth(tiny, 0, 0));

  // Barycentrics with equal scales are the edge ratios
  ScreenRecord tri;
  tri.vx[0] = 0;
  tri.vy[0] = 0;
  tri.vx[1] = 2560;
  tri.vy[1] = 0;
  tri.vx[2] = 0;
  tri.vy[2] = 2560;
  tri.det_positive = true;
  for (uint32_t& scale : tri.bary_scale) scale = fp::kOne;
  double b1 = 0;
  double b2 = 0;
  const double bound = bary_reference(geometry_from_record(tri), 1, 2, &b1, &b2);
  CHECK(bound == std::ldexp(1.0, -14) && std::fabs(b1 - 384.0 / 2560.0) < 1e-12 &&
            std::fabs(b2 - 640.0 / 2560.0) < 1e-12,
        "barycentrics of pixel (1, 2): %g %g", b1, b2);
  CHECK(bary_reference(geometry_from_record(tri), 20, 2, &b1, &b2) < 0, "no bound outside");

  // Constant z = 0.25, w = 1 stored through the depth surface
  const uint32_t size = 32;
  Scene scene;
  SceneBuilder b(scene);
  PassState pass = basic_pass(size, size);
  pass.depth.enable = true;
  pass.depth.load_op = LOAD_CLEAR;
  pass.depth.store_op = DEPTH_STORE_STORE;
  pass.depth.clear_depth = 0xFFFFFF;
  pass.depth.clear_stencil = 0x5A;
  pass.depth.base = 0x30000000;
  pass.depth.pitch = 128;
  b.pass_begin(pass);
  DrawState state = basic_state(size, size, 2);
  state.be.depth_test = true;
  state.be.depth_write = true;
  state.be.depth_func = CMP_LESS;
  b.draw_state(state);
  b.draw(TOPO_TRI_LIST, {at_pixel(0, 0, 0, size, size, 0.25f), at_pixel(1, 16, 0, size, size, 0.25f),
                         at_pixel(2, 0, 16, size, size, 0.25f)});
  // A farther triangle over the same pixels fails the depth test and runs zfail_op on the
  // back face, a nearer one passes and runs zpass_op
  DrawState stencil = state;
  stencil.be.depth_write = false;
  stencil.be.stencil_enable = true;
  for (StencilFace* face : {&stencil.be.stencil_front, &stencil.be.stencil_back}) {
    face->func = CMP_EQUAL;
    face->ref_value = 0x33;
    face->read_mask = 0x00;
    face->write_mask = 0x0F;
    face->zfail_op = SOP_INCR_SAT;
    face->zpass_op = SOP_REPLACE;
    face->fail_op = SOP_ZERO;
  }
  b.draw_state(stencil);
  b.draw(TOPO_TRI_LIST, {at_pixel(3, 0, 8, size, size, 0.5f), at_pixel(4, 8, 0, size, size, 0.5f),
                         at_pixel(5, 0, 0, size, size, 0.5f)});
  b.draw(TOPO_TRI_LIST, {at_pixel(6, 0, 12, size, size, 0.125f), at_pixel(7, 12, 12, size, size, 0.125f),
                         at_pixel(8, 12, 8, size, size, 0.125f)});
  b.pass_end();
  Memory mem;
  Model model(mem);
  model.run(scene);
  // floor(0.25 * (2^24 - 1) + 1/2) = 4194304
  CHECK(mem.read32(pass.depth.base + 2 * 128 + 4 * 9) == 0x5A400000u, "stored depth 0x%08x",
        mem.read32(pass.depth.base + 2 * 128 + 4 * 9));
  CHECK(mem.read32(pass.depth.base + 20 * 128 + 4 * 20) == 0x5AFFFFFFu, "clear depth elsewhere");
  // zfail: (0x5A & 0xF0) | (0x5B & 0x0F); zpass: (0x5A & 0xF0) | (0x33 & 0x0F), depth unchanged
  CHECK(mem.read32(pass.depth.base + 1 * 128 + 4 * 1) == 0x5B400000u, "zfail increments: 0x%08x",
        mem.read32(pass.depth.base + 1 * 128 + 4 * 1));
  CHECK(mem.read32(pass.depth.base + 10 * 128 + 4 * 10) == 0x53FFFFFFu, "zpass replaces: 0x%08x",
        mem.read32(pass.depth.base + 10 * 128 + 4 * 10));
}

// A 10-pixel triangle on the far plane of a 3840x2160 area passes LEQUAL against a cleared 1.0

static void test_far_plane() {
  const uint32_t width = 3840;
  const uint32_t height = 2160;
  Scene scene;
  SceneBuilder b(scene);
  PassState pass = basic_pass(width, height);
  pass.target[0].load_op = LOAD_LOAD;
  pass.depth.enable = true;
  pass.depth.load_op = LOAD_CLEAR;
  pass.depth.store_op = DEPTH_STORE_STORE;
  pass.depth.clear_depth = 0xFFFFFF;
  pass.depth.base = 0x60000000;
  pass.depth.pitch = width * 4;
  b.pass_begin(pass);
  DrawState state = basic_state(width, height, 4);
  state.be.depth_test = true;
  state.be.depth_write = true;
  state.be.depth_func = CMP_LEQUAL;
  b.draw_state(state);
  b.draw(TOPO_TRI_LIST, {at_pixel(0, 3800, 2100, width, height, 1.0f, 1.0f),
                         at_pixel(1, 3810, 2100, width, height, 1.0f, 1.0f),
                         at_pixel(2, 3800, 2104, width, height, 1.0f, 1.0f)});
  b.pass_end();
  CHECK(scene.ring_fits(), "ring fits");
  Memory mem;
  Model model(mem);
  const RunResult r = model.run(scene);
  CHECK(r.cfg_error == CFG_ERR_NONE, "3840x2160 is accepted");
  CHECK(r.triangles.size() == 1 && r.triangles[0].geometry.clamp, "one triangle with clamp");
  unsigned blended = 0;
  unsigned rastered = 0;
  for (const TriangleResult& t : r.triangles) {
    for (const BlockCoverage& blk : t.raster) {
      for (uint16_t q : blk.quad) rastered += popcount16(q);
    }
    for (const BlockCoverage& blk : t.blended) {
      for (uint16_t q : blk.quad) blended += popcount16(q);
    }
  }
  CHECK(rastered > 10 && blended == rastered, "far-plane samples all pass: %u of %u", blended,
        rastered);
  CHECK(mem.read32(pass.depth.base + 2101ull * pass.depth.pitch + 4 * 3801) == 0x00FFFFFFu,
        "depth stays 1.0");
  const uint32_t idx[3] = {0, 1, 2};
  CHECK(mem.read32(pass.target[0].base + 2101ull * pass.target[0].pitch + 4 * 3801) ==
            rgba8_of(shade_color(4, idx, 3801, 2101, 0)),
        "far-plane pixel is drawn");
}

// Command and configuration errors

static void test_errors() {
  {
    Scene scene;
    SceneBuilder b(scene);
    b.nop(2);
    b.raw({0x07000000});
    Memory mem;
    Model model(mem);
    const RunResult r = model.run(scene);
    CHECK(r.cmd_error == CMD_ERR_OPCODE && r.cmd_error_offset == 12 && r.cmd_rptr == 12,
          "unknown opcode at offset 12");
    CHECK(r.irq_status == (1u << IRQ_CMD_ERROR), "command error interrupt");
  }
  {
    Scene scene;
    SceneBuilder b(scene);
    b.raw({packet_header(OP_DRAW, 4), 0, 0, 0, 0});
    Memory mem;
    Model model(mem);
    const RunResult r = model.run(scene);
    CHECK(r.cmd_error == CMD_ERR_LENGTH && r.cmd_error_offset == 0, "malformed length");
  }
  {
    Scene scene;
    SceneBuilder b(scene);
    b.pass_end();
    Memory mem;
    Model model(mem);
    CHECK(model.run(scene).cmd_error == CMD_ERR_SEQUENCE, "PASS_END outside a pass");
  }
  {
    // 2912x2880 needs 46 x 45 bin pairs
    Scene scene;
    SceneBuilder b(scene);
    PassState pass = basic_pass(2912, 2880);
    b.pass_begin(pass);
    b.draw_state(basic_state(2912, 2880, 1));
    b.draw(TOPO_TRI_LIST, {at_pixel(0, 0, 0, 2912, 2880), at_pixel(1, 100, 0, 2912, 2880),
                           at_pixel(2, 0, 100, 2912, 2880)});
    b.pass_end();
    Memory mem;
    Model model(mem);
    const RunResult r = model.run(scene);
    CHECK(r.cfg_error == CFG_ERR_BIN_BANKS, "2912x2880 rejected: %u", r.cfg_error);
    CHECK(r.vertices_consumed == 3 && r.counters[CNT_TRI_IN] == 0, "dropped draw takes its vertices");
    CHECK(r.counters[CNT_PASSES] == 0 && r.irq_status == (1u << IRQ_CONFIG_ERROR), "no pass");
  }
  {
    // The ring limit of the 1920x1080 example: 147072 bytes
    PassState pass = basic_pass(1920, 1080);
    pass.ring_size = 147072;
    Scene scene;
    SceneBuilder b(scene);
    b.pass_begin(pass);
    b.pass_end();
    pass.ring_size = 147072 - 64;
    b.pass_begin(pass);
    b.pass_end();
    Memory mem;
    Model model(mem);
    const RunResult r = model.run(scene);
    CHECK(r.passes.size() == 2 && r.passes[0].valid && r.passes[1].cfg_error == CFG_ERR_RING,
          "ring limit 147072");
  }
  {
    // NaN vertex, frustum, zero area and cull
    const uint32_t size = 32;
    Scene scene;
    SceneBuilder b(scene);
    b.pass_begin(basic_pass(size, size));
    DrawState state = basic_state(size, size, 1);
    state.fe.cull_mode = CULL_BACK;
    b.draw_state(state);
    Vertex nan_vertex = at_pixel(9, 4, 4, size, size);
    nan_vertex.z = std::nanf("");
    const Vertex p0 = at_pixel(0, 0, 0, size, size);
    const Vertex p1 = at_pixel(1, 16, 0, size, size);
    const Vertex p2 = at_pixel(2, 0, 16, size, size);
    Vertex far0 = p0, far1 = p1, far2 = p2;
    far0.x = far1.x = far2.x = 3.0f;
    b.draw(TOPO_TRI_LIST, {p0, p1, nan_vertex, far0, far1, far2, p0, p1, p1, p0, p2, p1});
    b.pass_end();
    Memory mem;
    Model model(mem);
    const RunResult r = model.run(scene);
    CHECK(r.counters[CNT_TRI_IN] == 4 && r.counters[CNT_TRI_NAN] == 1 &&
              r.counters[CNT_TRI_FRUSTUM] == 1 && r.counters[CNT_TRI_ZERO_AREA] == 1 &&
              r.counters[CNT_TRI_CULLED] == 1,
          "rejection counters %u %u %u %u %u", r.counters[CNT_TRI_IN], r.counters[CNT_TRI_NAN],
          r.counters[CNT_TRI_FRUSTUM], r.counters[CNT_TRI_ZERO_AREA], r.counters[CNT_TRI_CULLED]);
  }
  {
    // A command error inside a pass ends it there: the same image as with a PASS_END
    const uint32_t size = 32;
    const std::vector<Vertex> triangle = {at_pixel(0, 2, 2, size, size),
                                          at_pixel(1, 30, 4, size, size),
                                          at_pixel(2, 6, 28, size, size)};
    Memory images[2];
    RunResult results[2];
    for (unsigned with_error = 0; with_error < 2; with_error++) {
      Scene scene;
      SceneBuilder b(scene);
      b.pass_begin(basic_pass(size, size));
      b.draw_state(basic_state(size, size, 1));
      b.draw(TOPO_TRI_LIST, triangle);
      if (with_error) {
        b.raw({0xEE000000});
      } else {
        b.pass_end();
      }
      Model model(images[with_error]);
      results[with_error] = model.run(scene);
    }
    const RunResult& r = results[1];
    CHECK(r.cmd_error == CMD_ERR_OPCODE && r.halted && r.cmd_rptr == 4 * (1 + 30 + 1 + 14 + 1 + 3),
          "opcode error after the draw: code %u rptr %u", r.cmd_error, r.cmd_rptr);
    CHECK(r.passes.size() == 1 && r.passes[0].ended && r.passes[0].jobs.size() == 1 &&
              r.passes[0].jobs[0].last_of_pass,
          "the error ends the pass with its last job");
    CHECK(r.irq_status == ((1u << IRQ_CMD_ERROR) | (1u << IRQ_PASS_DONE)),
          "command error and pass done: 0x%x", r.irq_status);
    const PassState pass = basic_pass(size, size);
    const uint64_t bytes = uint64_t(pass.target[0].pitch) * size;
    CHECK(images[0].equal_range(images[1], pass.target[0].base, bytes, nullptr) &&
              images[1].read32(pass.target[0].base + 8 * pass.target[0].pitch + 4 * 8) !=
                  pass.target[0].clear_color,
          "the pass ended by the error is rendered as with its PASS_END");
    uint32_t status = 0;
    CHECK(r.expected_register(0x00C, &status) && status == 0x3, "STATUS 0x%x after the error",
          status);
  }
  {
    // DRAW_STATE in a dropped pass: the draws of a later pass keep the last valid state
    const uint32_t size = 32;
    const std::vector<Vertex> triangle = {at_pixel(0, 2, 2, size, size),
                                          at_pixel(1, 30, 4, size, size),
                                          at_pixel(2, 6, 28, size, size)};
    DrawState first = basic_state(size, size, 11);
    first.fe.front_face = FRONT_CW;
    DrawState dropped = basic_state(size, size, 22);
    dropped.fe.front_face = FRONT_CCW;
    dropped.fe.cull_mode = CULL_FRONT;
    RunResult results[2];
    for (unsigned with_dropped = 0; with_dropped < 2; with_dropped++) {
      Scene scene;
      SceneBuilder b(scene);
      b.pass_begin(basic_pass(size, size));
      b.draw_state(first);
      b.draw(TOPO_TRI_LIST, triangle);
      b.pass_end();
      if (with_dropped) {
        PassState invalid = basic_pass(size, size);
        invalid.width = 0;
        b.pass_begin(invalid, false);
        b.draw_state(dropped);
        b.draw(TOPO_TRI_LIST, triangle);
        b.pass_end();
      }
      b.pass_begin(basic_pass(size, size));
      b.draw(TOPO_TRI_LIST, triangle);
      b.pass_end();
      Memory mem;
      Model model(mem);
      results[with_dropped] = model.run(scene);
    }
    const RunResult& r = results[1];
    CHECK(r.cfg_error == CFG_ERR_AREA && r.vertices_consumed == 9, "dropped pass takes its vertices");
    CHECK(r.triangles.size() == 2 && results[0].triangles.size() == 2 &&
              r.triangles[1].id.draw_id == 11 &&
              r.triangles[1].geometry.front_facing == results[0].triangles[1].geometry.front_facing,
          "the last pass draws with the first pass's state: %zu triangles", r.triangles.size());
  }
}

// Strips, fans and restart

static void test_assembly() {
  DrawCmd strip;
  strip.topology = TOPO_TRI_STRIP;
  strip.restart_enable = true;
  strip.restart_index = 99;
  std::vector<Vertex> v(8);
  const uint32_t idx[8] = {0, 1, 2, 3, 99, 4, 5, 6};
  for (int k = 0; k < 8; k++) v[k].index = idx[k];
  const auto tris = assemble(strip, v);
  CHECK(tris.size() == 3, "strip with restart builds 3 triangles");
  if (tris.size() == 3) {
    CHECK(tris[0] == (std::array<size_t, 3>{0, 1, 2}) && tris[1] == (std::array<size_t, 3>{2, 1, 3}) &&
              tris[2] == (std::array<size_t, 3>{5, 6, 7}),
          "strip order and parity restart");
  }
  DrawCmd fan;
  fan.topology = TOPO_TRI_FAN;
  const auto fans = assemble(fan, std::vector<Vertex>(5));
  CHECK(fans.size() == 3 && fans[2] == (std::array<size_t, 3>{0, 3, 4}), "fan");
  DrawCmd list;
  list.restart_enable = true;
  list.restart_index = 99;
  const auto lists = assemble(list, v);
  CHECK(lists.size() == 2 && lists[0] == (std::array<size_t, 3>{0, 1, 2}) &&
            lists[1] == (std::array<size_t, 3>{5, 6, 7}),
        "restart drops the unfinished list triangle");
}

// Partial renders: a small ring gives the same image as a large one, and each bin lists each
// triangle exactly once across the jobs

static Scene overlap_scene(uint32_t ring_size, uint32_t* triangles) {
  const uint32_t width = 96;
  const uint32_t height = 64;
  Scene scene;
  SceneBuilder b(scene);
  PassState pass = basic_pass(width, height);
  pass.ring_size = ring_size;
  pass.depth.enable = true;
  pass.depth.load_op = LOAD_CLEAR;
  pass.depth.clear_depth = 0xFFFFFF;
  pass.depth.base = 0x30000000;
  pass.depth.pitch = 512;
  b.pass_begin(pass);
  uint64_t seed = 7;
  *triangles = 0;
  for (int draw = 0; draw < 6; draw++) {
    DrawState state = basic_state(width, height, uint16_t(100 + draw));
    state.be.depth_test = true;
    state.be.depth_write = draw % 2 == 0;
    state.be.depth_func = CMP_LEQUAL;
    state.be.may_discard = draw == 3;
    state.be.blend[0].enable = true;
    state.be.blend[0].src_rgb = BF_SRC_ALPHA;
    state.be.blend[0].dst_rgb = BF_ONE_MINUS_SRC_ALPHA;
    state.be.blend[0].src_alpha = BF_ONE;
    state.be.blend[0].dst_alpha = BF_ONE_MINUS_SRC_ALPHA;
    b.draw_state(state);
    std::vector<Vertex> list;
    for (int t = 0; t < 12; t++) {
      for (int k = 0; k < 3; k++) {
        seed = seed * 6364136223846793005ull + 1442695040888963407ull;
        const double x = double((seed >> 33) % (width * 256 + 2000)) / 256.0 - 4;
        const double y = double((seed >> 13) % (height * 256 + 2000)) / 256.0 - 4;
        const float z = float((seed >> 50) % 1000) / 1000.0f;
        list.push_back(at_pixel(uint32_t(list.size()), x, y, width, height, z));
      }
      (*triangles)++;
    }
    b.draw(TOPO_TRI_LIST, list);
  }
  b.pass_end();
  return scene;
}

static void test_partial() {
  uint32_t triangles = 0;
  const Scene large = overlap_scene(1 << 20, &triangles);
  // 3 x 2 bins: headers 64, and the minimum 192 + 6 x 64
  const Scene small = overlap_scene(64 + 192 + 6 * 64 + 128, &triangles);
  Memory mem_large;
  Memory mem_small;
  Model model_large(mem_large);
  Model model_small(mem_small);
  const RunResult a = model_large.run(large);
  const RunResult c = model_small.run(small);
  CHECK(a.cfg_error == CFG_ERR_NONE && c.cfg_error == CFG_ERR_NONE, "both rings accepted");
  CHECK(a.counters[CNT_PARTIAL] == 0 && c.counters[CNT_PARTIAL] > 3, "partial renders: %u",
        c.counters[CNT_PARTIAL]);

  std::string diff;
  for (const SurfaceRange& range : large.surfaces) {
    CHECK(mem_large.equal_range(mem_small, range.addr, range.bytes, &diff),
          "%s differs with partial renders: %s", range.name.c_str(), diff.c_str());
  }

  // Across the jobs every bin lists each triangle once, in submission order
  std::map<std::pair<uint32_t, uint32_t>, std::vector<int32_t>> per_bin_small;
  std::map<std::pair<uint32_t, uint32_t>, std::vector<int32_t>> per_bin_large;
  for (const JobLists& job : c.passes.at(0).jobs) {
    for (const BinList& bin : job.bins) {
      for (const ListEntry& e : bin.entries) per_bin_small[{bin.bx, bin.by}].push_back(e.triangle);
    }
  }
  for (const BinList& bin : a.passes.at(0).jobs.at(0).bins) {
    for (const ListEntry& e : bin.entries) per_bin_large[{bin.bx, bin.by}].push_back(e.triangle);
  }
  CHECK(per_bin_small == per_bin_large, "bins list the same triangles across partial jobs");
  CHECK(c.passes.at(0).jobs.back().last_of_pass && !c.passes.at(0).jobs.front().last_of_pass,
        "job flags");
  CHECK(a.counters[CNT_GROUPS] <= a.counters_max[CNT_GROUPS], "group bounds");
  CHECK(c.irq_status & (1u << IRQ_PASS_DONE), "pass done");
}

// Homogeneous path: the triple examples of the assembly section, and a cube around the eye whose
// faces cover every sample of the screen exactly once although most of them cross the eye plane

static void test_homogeneous_triples() {
  FeState identity;
  identity.vp_x_scale = identity.vp_y_scale = fp::kOne;
  Vertex v;
  v.x = 1.0f;
  v.y = 0.0f;
  v.w = 0.0f;
  TransformedVertex t = transform_vertex(v, identity);
  CHECK(!t.snapped && t.X == (int64_t(1) << 39) && t.Y == 0 && t.W == 0 && t.k == 31,
        "triple of (1, 0, 0)");
  v.x = -3.0f;
  v.y = 1.0f;
  v.w = -0.5f;
  t = transform_vertex(v, identity);
  CHECK(t.X == -3 * (int64_t(1) << 38) && t.Y == (int64_t(1) << 38) && t.W == -(int64_t(1) << 29) &&
            t.k == 30,
        "triple of (-3, 1, -0.5)");
  v.x = 1.5f;
  v.y = 2.0f;
  v.w = std::ldexp(1.0f, -31);
  t = transform_vertex(v, identity);
  CHECK(t.X == 3 * (int64_t(1) << 37) && t.Y == (int64_t(1) << 39) && t.W == 0 && t.k == 30,
        "triple of (1.5, 2, 2^-31)");
}

static void test_homogeneous_cube(bool msaa4) {
  const uint32_t width = 100;
  const uint32_t height = 70;
  Scene scene;
  SceneBuilder b(scene);
  PassState pass = basic_pass(width, height);
  pass.msaa4 = msaa4;
  pass.target[0].ms_base = 0x20000000;
  b.pass_begin(pass);
  b.draw_state(basic_state(width, height, 8));

  // Cube corners in view space, turned and moved a little so that no edge is degenerate
  const double turn_y = 0.37;
  const double turn_x = 0.21;
  std::vector<Vertex> corners;
  for (int n = 0; n < 8; n++) {
    double x = (n & 1) ? 1.0 : -1.0;
    double y = (n & 2) ? 1.0 : -1.0;
    double z = (n & 4) ? 1.0 : -1.0;
    const double x1 = x * std::cos(turn_y) + z * std::sin(turn_y);
    const double z1 = -x * std::sin(turn_y) + z * std::cos(turn_y);
    const double y2 = y * std::cos(turn_x) - z1 * std::sin(turn_x);
    const double z2 = y * std::sin(turn_x) + z1 * std::cos(turn_x);
    Vertex c;
    c.index = uint32_t(n);
    // A wide field of view puts every side face on the screen
    c.x = float(0.3 * (x1 + 0.1));
    c.y = float(0.3 * (y2 - 0.07));
    c.w = float(-(z2 + 0.05));  // the eye looks down -z
    c.z = 0.5f * c.w;
    corners.push_back(c);
  }
  const int faces[6][4] = {{0, 1, 3, 2}, {4, 5, 7, 6}, {0, 1, 5, 4},
                           {2, 3, 7, 6}, {0, 2, 6, 4}, {1, 3, 7, 5}};
  std::vector<Vertex> list;
  for (const auto& f : faces) {
    list.insert(list.end(), {corners[f[0]], corners[f[1]], corners[f[2]]});
    list.insert(list.end(), {corners[f[0]], corners[f[2]], corners[f[3]]});
  }
  b.draw(TOPO_TRI_LIST, list);
  b.pass_end();

  Memory mem;
  Model model(mem);
  const RunResult r = model.run(scene);
  const auto counts = coverage_counts(r);
  const uint64_t samples = uint64_t(width) * height * (msaa4 ? 4 : 1);
  unsigned twice = 0;
  for (const auto& [key, n] : counts) twice += n != 1;
  CHECK(counts.size() == samples && twice == 0,
        "cube (msaa4 %d): %zu of %llu samples covered, %u more than once; %u homogeneous, "
        "%u rejected behind the eye",
        msaa4, counts.size(), static_cast<unsigned long long>(samples), twice,
        r.counters[CNT_TRI_HOMOG], r.counters[CNT_TRI_FRUSTUM]);
  CHECK(r.counters[CNT_TRI_HOMOG] >= 6, "faces across the eye plane take the homogeneous path");

  // Every covered sample is at depth 0.5 give or take rounding, so everything is blended
  unsigned blended = 0;
  for (const TriangleResult& t : r.triangles) {
    for (const BlockCoverage& blk : t.blended) {
      for (uint16_t q : blk.quad) blended += popcount16(q);
    }
  }
  CHECK(blended == samples, "blended %u of %llu samples", blended,
        static_cast<unsigned long long>(samples));

  // Homogeneous records decode from the ring like screen ones
  JobLists decoded;
  std::string error;
  std::string diff;
  CHECK(decode_lists(mem, pass, &decoded, &error), "decode: %s", error.c_str());
  CHECK(compare_lists(r.passes.at(0).jobs.at(0), decoded, &diff), "lists: %s", diff.c_str());
}

// Allocation order and a partial render on a ring sized by hand

static void test_allocation() {
  {
    // The example of the allocation order: state at A, record at A + 64, chunks after them
    Scene scene;
    SceneBuilder b(scene);
    const PassState pass = basic_pass(64, 32);
    b.pass_begin(pass);
    b.draw_state(basic_state(64, 32, 1));
    b.draw(TOPO_TRI_LIST, {at_pixel(0, 10, 4, 64, 32), at_pixel(1, 50, 4, 64, 32),
                           at_pixel(2, 10, 20, 64, 32)});
    b.pass_end();
    Memory mem;
    Model model(mem);
    const RunResult r = model.run(scene);
    const JobLists& job = r.passes.at(0).jobs.at(0);
    CHECK(job.bins.size() == 2 && job.bins[0].header.head_chunk == 192 &&
              job.bins[1].header.head_chunk == 256 && job.bins[0].entries.at(0).record_line == 2 &&
              job.bins[0].entries.at(0).record.state_line == 1,
          "state at 64, record at 128, chunks at 192 and 256");
  }
  {
    // 64x32 area, minimum ring 384: three records fit after the first state and chunk
    Scene scene;
    SceneBuilder b(scene);
    PassState pass = basic_pass(64, 32);
    pass.ring_size = 384;
    b.pass_begin(pass);
    b.draw_state(basic_state(64, 32, 1));
    std::vector<Vertex> list;
    for (uint32_t t = 0; t < 6; t++) {
      list.push_back(at_pixel(3 * t, 2 + t, 2, 64, 32));
      list.push_back(at_pixel(3 * t + 1, 20 + t, 2, 64, 32));
      list.push_back(at_pixel(3 * t + 2, 2 + t, 20, 64, 32));
    }
    b.draw(TOPO_TRI_LIST, list);
    b.pass_end();
    Memory mem;
    Model model(mem);
    const RunResult r = model.run(scene);
    CHECK(r.cfg_error == CFG_ERR_NONE && r.counters[CNT_PARTIAL] == 1, "one partial render");
    const auto& jobs = r.passes.at(0).jobs;
    CHECK(jobs.size() == 2 && jobs[0].partial && jobs[1].last_of_pass && !jobs[1].first_of_pass,
          "a partial job then the last job");
    if (jobs.size() == 2) {
      for (unsigned j = 0; j < 2; j++) {
        const auto& entries = jobs[j].bins[0].entries;
        CHECK(entries.size() == 3 && entries[0].record_line == 2 && entries[1].record_line == 4 &&
                  entries[2].record_line == 5 && entries[0].triangle == int32_t(3 * j),
              "job %u lists records 2, 4 and 5", j);
      }
    }
  }
}

// Groups sent to the shader. A block that a triangle covers whole gives four groups; a block
// that the diagonal of a square splits gives three per half (see the class counts below).

struct GroupDraw {
  bool discard = false;
  float z = 0.5f;
  bool square = false;  // the 32x32 square of tile 0, else a triangle over the whole area
};

static RunResult run_group_scene(const std::vector<GroupDraw>& draws) {
  const uint32_t width = 64;
  const uint32_t height = 32;
  Scene scene;
  SceneBuilder b(scene);
  PassState pass = basic_pass(width, height);
  pass.depth.enable = true;
  pass.depth.load_op = LOAD_CLEAR;
  pass.depth.store_op = DEPTH_STORE_STORE;
  pass.depth.clear_depth = 0xFFFFFF;
  pass.depth.base = 0x30000000;
  pass.depth.pitch = 256;
  b.pass_begin(pass);
  uint32_t index = 0;
  for (size_t n = 0; n < draws.size(); n++) {
    DrawState state = basic_state(width, height, uint16_t(n + 1));
    state.be.depth_test = true;
    state.be.depth_write = true;
    state.be.depth_func = CMP_LESS;
    state.be.may_discard = draws[n].discard;
    b.draw_state(state);
    const float z = draws[n].z;
    if (draws[n].square) {
      const Vertex v0 = at_pixel(index++, 0, 0, width, height, z);
      const Vertex v1 = at_pixel(index++, 32, 0, width, height, z);
      const Vertex v2 = at_pixel(index++, 32, 32, width, height, z);
      const Vertex v3 = at_pixel(index++, 0, 32, width, height, z);
      b.draw(TOPO_TRI_LIST, {v0, v1, v2, v0, v2, v3});
    } else {
      b.draw(TOPO_TRI_LIST, {at_pixel(index, 0, 0, width, height, z),
                             at_pixel(index + 1, 256, 0, width, height, z),
                             at_pixel(index + 2, 0, 256, width, height, z)});
      index += 3;
    }
  }
  b.pass_end();
  Memory mem;
  Model model(mem);
  return model.run(scene);
}

static void test_group_count() {
  // Whole area: 2 tiles of 16 blocks, four groups each
  const uint32_t whole = 2 * 16 * 4;
  // Diagonal block of the square: the upper half has 3, 3, 1, 3 quads in its four parity
  // classes and the lower half 3, 1, 3, 3, so three groups each. 12 blocks are whole.
  const uint32_t square = 12 * 4 + 4 * (3 + 3);

  auto expect = [](const RunResult& r, uint32_t low, uint32_t high, const char* what) {
    CHECK(r.counters[CNT_GROUPS] == low && r.counters_max[CNT_GROUPS] == high,
          "%s: groups %u to %u, expected %u to %u", what, r.counters[CNT_GROUPS],
          r.counters_max[CNT_GROUPS], low, high);

    // The group stream tells the same counts, the two tiles take buffers 0 and 1, and each
    // tile's groups come in draw order
    uint32_t certain = 0, possible = 0;
    int last_triangle = -1;
    uint32_t last_tile = 0;
    for (const ExpectedGroup& g : r.groups) {
      certain += g.certain() ? 1 : 0;
      possible += g.possible() ? 1 : 0;
      CHECK(g.buffer == (g.tile_x & 1), "%s: tile %u in buffer %u", what, g.tile_x, g.buffer);
      if (g.tile_x != last_tile) last_triangle = -1;
      CHECK(g.triangle >= last_triangle, "%s: triangle %d after %d in tile %u", what, g.triangle,
            last_triangle, g.tile_x);
      last_triangle = g.triangle;
      last_tile = g.tile_x;
      CHECK(g.can_be_early != g.may_discard, "%s: discard draw group may go early", what);
      for (unsigned i = 0; i < 4; i++) {
        CHECK((g.early[i] & ~g.late[i]) == 0, "%s: early coverage outside the depth range", what);
        CHECK(g.quad[i] >= 0 || g.late[i] == 0, "%s: coverage in an empty slot", what);
      }
    }
    CHECK(certain == low && possible == high, "%s: group stream holds %u to %u groups", what,
          certain, possible);
  };

  // Early groups that lose every sample never reach the shader
  expect(run_group_scene({{false, 0.5f}, {false, 0.75f}}), whole, whole, "hidden draw");
  expect(run_group_scene({{false, 0.5f}, {false, 0.75f}, {false, 0.25f}}), 2 * whole, 2 * whole,
         "hidden then nearer draw");

  // A discard draw counts every group with a sample in range, discarded or not
  const RunResult base = run_group_scene({{false, 0.25f}, {true, 0.125f, true}});
  expect(base, whole + square, whole + square, "discard square");

  // Behind the square's late groups, tile 0 of a hidden draw may go either way; tile 1 is early
  expect(run_group_scene({{false, 0.25f}, {true, 0.125f, true}, {false, 0.75f}}), whole + square,
         whole + square + whole / 2, "hidden draw behind late groups");
  expect(run_group_scene({{false, 0.25f}, {true, 0.125f, true}, {false, 0.0625f}}),
         2 * whole + square, 2 * whole + square, "visible draw behind late groups");

  // Groups behind the square's late groups in tile 0 can go either way, the rest only early
  const RunResult behind = run_group_scene({{false, 0.25f}, {true, 0.125f, true}, {false, 0.75f}});
  uint32_t either = 0;
  for (const ExpectedGroup& g : behind.groups) {
    if (g.draw_id != 3) continue;
    CHECK(g.can_be_late == (g.tile_x == 0), "hidden draw: tile %u group late %u", g.tile_x,
          g.can_be_late);
    CHECK(!g.issued_early() && g.issued_late(), "hidden draw: group issued early %u late %u",
          g.issued_early(), g.issued_late());
    either += g.can_be_late ? 1 : 0;
  }
  CHECK(either == whole / 2, "hidden draw: %u groups can be late, expected %u", either, whole / 2);
}

// Groups that test depth or stencil go late when their block is not ready, which can happen in a
// tile that loads or in one whose slot's words an earlier tile held

struct LateDraw {
  bool depth = false;
  bool stencil = false;
  float z = 0.5f;
};

struct LatePass {
  uint8_t tile_size = TILE_32X32;
  bool deep = false;  // 4x with three RGBA16F targets, six layers
  uint32_t width = 128;
  uint32_t height = 32;
  bool load = false;
  std::vector<LateDraw> draws;
};

static RunResult run_late_scene(const std::vector<LatePass>& passes) {
  Scene scene;
  SceneBuilder b(scene);
  uint32_t index = 0;
  uint16_t draw_id = 1;
  for (size_t n = 0; n < passes.size(); n++) {
    const LatePass& p = passes[n];
    PassState pass = basic_pass(p.width, p.height);
    pass.tile_size = p.tile_size;
    pass.ring_base = 0x40000000 + 0x1000000 * n;
    const uint64_t surface = 0x1000000 * (8 * n + 1);
    if (p.deep) {
      pass.msaa4 = true;
      for (unsigned t = 0; t < 3; t++) {
        pass.target[t] = pass.target[0];
        pass.target[t].format = FMT_RGBA16F;
        pass.target[t].pitch = (p.width * 8 + 63) / 64 * 64;
        pass.target[t].base = surface + 0x200000 * t;
        pass.target[t].ms_base = surface + 0x800000 + 0x400000 * t;
      }
    } else {
      pass.target[0].base = surface;
    }
    pass.depth.enable = true;
    pass.depth.load_op = p.load ? LOAD_LOAD : LOAD_CLEAR;
    pass.depth.store_op = DEPTH_STORE_STORE;
    pass.depth.clear_depth = 0xFFFFFF;
    pass.depth.base = surface + 0x2000000;
    pass.depth.ms_base = surface + 0x3000000;
    pass.depth.pitch = (p.width * 4 + 63) / 64 * 64;
    b.pass_begin(pass);
    const uint32_t w = p.width, h = p.height;
    for (const LateDraw& d : p.draws) {
      DrawState state = basic_state(w, h, draw_id++);
      for (unsigned t = 0; t < 3; t++) state.be.blend[t].write_mask = 0xF;
      state.be.depth_test = d.depth;
      state.be.depth_write = d.depth;
      state.be.depth_func = CMP_LESS;
      if (d.stencil) {
        // Fails against the cleared stencil, so an early test removes every sample
        StencilFace face;
        face.func = CMP_EQUAL;
        face.ref_value = 1;
        face.read_mask = face.write_mask = 0xFF;
        face.fail_op = SOP_INCR_WRAP;
        state.be.stencil_enable = true;
        state.be.stencil_front = state.be.stencil_back = face;
      }
      b.draw_state(state);
      const Vertex v0 = at_pixel(index++, 0, 0, w, h, d.z);
      const Vertex v1 = at_pixel(index++, w, 0, w, h, d.z);
      const Vertex v2 = at_pixel(index++, w, h, w, h, d.z);
      const Vertex v3 = at_pixel(index++, 0, h, w, h, d.z);
      b.draw(TOPO_TRI_LIST, {v0, v1, v2, v0, v2, v3});
    }
    b.pass_end();
  }
  Memory mem;
  Model model(mem);
  return model.run(scene);
}

// Tiles in the order of their first group, each with the slot it must take and whether its
// depth and stencil tested groups may be late. Draws that test neither stay early, and come
// first in each tile so that no late group is ahead of them. Every scene has a draw that only
// a late test lets through.
struct LateTile {
  uint8_t slot;
  bool may_wait;
};

static void expect_late(const RunResult& r, const std::vector<LateTile>& tiles,
                        const std::set<uint16_t>& tested, const char* what) {
  CHECK(r.cfg_error == CFG_ERR_NONE && r.cmd_error == CMD_ERR_NONE, "%s: errors", what);
  size_t tile = 0;
  uint64_t key = ~uint64_t(0);
  uint32_t certain = 0, possible = 0, wrong = 0, either = 0, only_late = 0;
  for (const ExpectedGroup& g : r.groups) {
    const uint64_t pass = r.triangles.at(size_t(g.triangle)).id.pass;
    const uint64_t here = pass << 48 | uint64_t(g.tile_y) << 24 | g.tile_x;
    if (key != ~uint64_t(0) && here != key) tile++;
    key = here;
    certain += g.certain() ? 1 : 0;
    possible += g.possible() ? 1 : 0;
    if (tile >= tiles.size()) {
      wrong++;
      continue;
    }
    const bool late = tested.count(g.draw_id) && tiles[tile].may_wait;
    if (g.slot != tiles[tile].slot || g.buffer != (tiles[tile].slot & 1) || g.can_be_late != late ||
        !g.can_be_early) {
      if (wrong++ < 3) {
        CHECK(false, "%s: tile %zu (%u,%u) draw %u: slot %u buffer %u late %u, expected slot %u "
              "late %u", what, tile, g.tile_x, g.tile_y, g.draw_id, g.slot, g.buffer,
              g.can_be_late, tiles[tile].slot, late);
      }
    }
    either += g.can_be_late ? 1 : 0;
    only_late += g.possible() && !g.certain() ? 1 : 0;
  }
  CHECK(wrong == 0 && tile + 1 == tiles.size(), "%s: %u groups differ, %zu tiles of %zu", what,
        wrong, tile + 1, tiles.size());
  CHECK(r.counters[CNT_GROUPS] == certain && r.counters_max[CNT_GROUPS] == possible,
        "%s: groups %u to %u, the stream holds %u to %u", what, r.counters[CNT_GROUPS],
        r.counters_max[CNT_GROUPS], certain, possible);
  bool any_wait = false;
  for (const LateTile& t : tiles) any_wait |= t.may_wait;
  CHECK(any_wait == (either > 0) && any_wait == (only_late > 0),
        "%s: %u groups can be late, %u of them reach the shader only if late", what, either,
        only_late);
}

static std::vector<LateTile> late_tiles(const std::vector<uint8_t>& slots, size_t exact) {
  std::vector<LateTile> tiles;
  for (size_t k = 0; k < slots.size(); k++) tiles.push_back({slots[k], k >= exact});
  return tiles;
}

static void test_late_blocks() {
  const LateDraw plain;
  LateDraw visible, hidden, stencil;
  visible.depth = hidden.depth = true;
  visible.z = 0.25f;
  hidden.z = 0.75f;
  stencil.stencil = true;

  // Four 32x32 tiles in slots 0, 1, 0, 1: the first tile of each slot clears blocks that no
  // tile held, so only the last two may go late. Behind early groups the hidden draw never
  // reaches the shader, late it does.
  LatePass cleared;
  cleared.draws = {plain, visible, hidden};
  expect_late(run_late_scene({cleared}), late_tiles({0, 1, 0, 1}, 2), {2, 3}, "32x32 cleared");

  // Every tile of a pass that loads may go late, and so may a stencil draw
  LatePass loaded = cleared;
  loaded.load = true;
  expect_late(run_late_scene({loaded}), late_tiles({0, 1, 0, 1}, 0), {2, 3}, "32x32 loaded");
  LatePass stenciled;
  stenciled.draws = {plain, stencil};
  expect_late(run_late_scene({stenciled}), late_tiles({0, 1, 0, 1}, 2), {2}, "32x32 stencil");

  // Shallow 16x16 tiles use eight slots, each first in its own blocks
  LatePass small;
  small.tile_size = TILE_16X16;
  small.width = 128;
  small.height = 32;
  small.draws = {plain, visible, hidden};
  std::vector<uint8_t> slots;
  for (unsigned k = 0; k < 16; k++) slots.push_back(uint8_t(k % 8));
  expect_late(run_late_scene({small}), late_tiles(slots, 8), {2, 3}, "16x16 shallow");

  // Deep 32x16 tiles have one slot a buffer, deep 16x16 tiles two
  LatePass deep;
  deep.tile_size = TILE_32X16;
  deep.deep = true;
  deep.width = 64;
  deep.draws = {plain, visible, hidden};
  expect_late(run_late_scene({deep}), late_tiles({0, 1, 0, 1}, 2), {2, 3}, "32x16 deep");
  deep.tile_size = TILE_16X16;
  expect_late(run_late_scene({deep}), late_tiles({0, 1, 2, 3, 0, 1, 2, 3}, 4), {2, 3},
              "16x16 deep");

  // A layout change takes the first slot of the other buffer. After two 32x16 tiles in blocks 0
  // to 7 of each buffer, 16x16 slots 0 to 3 lie in held blocks and slots 4 to 7 in fresh ones.
  LatePass wide;
  wide.tile_size = TILE_32X16;
  wide.width = 32;
  wide.draws = {plain, visible, hidden};
  LatePass after = small;
  after.width = 64;
  std::vector<LateTile> change = late_tiles({0, 1}, 2);
  for (uint8_t slot = 0; slot < 8; slot++) change.push_back({slot, slot < 4});
  expect_late(run_late_scene({wide, after}), change, {2, 3, 5, 6}, "32x16 then 16x16");
}

// Failed list reads. The fetcher reads ahead of the end of a list, so a later failure whose
// address it can learn may be recorded first; one it cannot reach may not.

static Scene fetch_scene() {
  const uint32_t size = 32;
  Scene scene;
  SceneBuilder b(scene);
  b.pass_begin(basic_pass(size, size));
  b.draw_state(basic_state(size, size, 4));
  std::vector<Vertex> list;
  for (uint32_t n = 0; n < 20; n++) {
    const double x = 6.0 * (n % 5);
    const double y = 6.0 * (n / 5);
    list.push_back(at_pixel(3 * n, x, y, size, size));
    list.push_back(at_pixel(3 * n + 1, x + 5, y, size, size));
    list.push_back(at_pixel(3 * n + 2, x, y + 5, size, size));
  }
  b.draw(TOPO_TRI_LIST, list);
  b.pass_end();
  return scene;
}

static RunResult run_with_faults(const Scene& clean, const std::vector<MemoryFault>& faults) {
  Scene scene = clean;
  scene.faults = faults;
  Memory mem;
  Model model(mem);
  return model.run(scene);
}

static void test_fetch_errors() {
  const Scene clean = fetch_scene();
  Memory probe;
  Model probe_model(probe);
  const RunResult first = probe_model.run(clean);
  if (first.passes.size() != 1 || first.passes[0].jobs.size() != 1 ||
      first.passes[0].jobs[0].bins.at(0).entries.size() != 20) {
    CHECK(false, "fetch scene: one job with 20 entries in its bin");
    return;
  }
  const PassState& pass = first.passes[0].state;
  const BinList& bin = first.passes[0].jobs[0].bins[0];
  auto record_fault = [&](size_t entry, uint8_t resp) {
    MemoryFault fault;
    fault.line_addr = pass.ring_base + 64ull * bin.entries[entry].record_line;
    fault.resp = resp;
    return fault;
  };
  MemoryFault chunk_fault;
  chunk_fault.line_addr = pass.ring_base + bin.header.head_chunk;
  const MemoryFault early = record_fault(2, AXI_SLVERR);
  const MemoryFault later = record_fault(5, AXI_DECERR);
  const MemoryFault far = record_fault(17, AXI_DECERR);  // named from chunk 1

  auto possible = [](const RunResult& r, const MemoryFault& f) {
    for (const AxiErrorRecord& e : r.axi_errors_possible) {
      if (e.addr == f.line_addr && e.resp == f.resp && e.client == CLIENT_FETCH) return true;
    }
    return false;
  };
  auto drawn = [](const RunResult& r) {
    unsigned n = 0;
    for (const TriangleResult& t : r.triangles) n += t.raster.empty() ? 0 : 1;
    return n;
  };
  uint32_t value = 0;

  // One failure: entries 0 and 1 are drawn and AXI_ERROR holds the record line
  {
    const RunResult r = run_with_faults(clean, {early});
    CHECK(drawn(r) == 2 && r.axi_errors.size() == 1 && r.axi_errors_possible.empty(),
          "one record fault: %u drawn, %zu errors", drawn(r), r.axi_errors.size());
    CHECK(r.expected_register(0x040, &value) && value == 0x80000022u, "AXI_ERROR 0x%08x", value);
    CHECK(r.expected_register(0x044, &value) && value == uint32_t(early.line_addr),
          "AXI_ERROR_ADDR_LO 0x%08x", value);
  }

  // A second failure further on in the same chunk may be read ahead and recorded first
  {
    const RunResult r = run_with_faults(clean, {early, later});
    CHECK(drawn(r) == 2 && r.axi_errors.size() == 1 && r.axi_errors[0].addr == early.line_addr,
          "two record faults: the list ends at entry 2");
    CHECK(possible(r, later), "the later record fault is possible");
    CHECK(!r.expected_register(0x040, &value), "AXI_ERROR is not predicted");
    CHECK(r.irq_status & (1u << IRQ_AXI_ERROR), "memory error interrupt");
  }

  // Chunk 1 is reached through the last line of chunk 0, which reads without error
  {
    const RunResult r = run_with_faults(clean, {early, far});
    CHECK(drawn(r) == 2 && possible(r, far), "a record named by chunk 1 is possible");
  }

  // A failed chunk line hides everything behind it
  {
    const RunResult r = run_with_faults(clean, {chunk_fault, far});
    CHECK(drawn(r) == 0 && r.axi_errors.size() == 1 && r.axi_errors_possible.empty(),
          "chunk fault: %u drawn, %zu errors, %zu possible", drawn(r), r.axi_errors.size(),
          r.axi_errors_possible.size());
    CHECK(r.expected_register(0x044, &value) && value == uint32_t(chunk_fault.line_addr),
          "AXI_ERROR_ADDR_LO names the chunk line: 0x%08x", value);
  }
}

// Two passes on one ring: the model runs them in turn, so the ring ends with the second pass's
// lists, and it notes the software rule that makes this safe

static void test_shared_ring() {
  const uint32_t size = 64;
  Scene scene;
  SceneBuilder b(scene);
  const PassState pass = basic_pass(size, size);
  for (uint32_t n = 0; n < 2; n++) {
    b.pass_begin(pass);
    b.draw_state(basic_state(size, size, uint16_t(n + 1)));
    const double x = 40.0 * n;
    b.draw(TOPO_TRI_LIST, {at_pixel(3 * n, x, 0, size, size),
                           at_pixel(3 * n + 1, x + 20, 0, size, size),
                           at_pixel(3 * n + 2, x, 20, size, size)});
    b.pass_end();
  }
  Memory mem;
  Model model(mem);
  const RunResult r = model.run(scene);
  bool noted = false;
  for (const std::string& note : r.notes) {
    noted |= note.find("reuses ring space of pass 0") != std::string::npos;
  }
  CHECK(noted, "ring reuse is noted");
  JobLists decoded;
  std::string error;
  std::string diff;
  CHECK(decode_lists(mem, pass, &decoded, &error), "decode: %s", error.c_str());
  CHECK(r.passes.size() == 2 && r.passes[1].jobs.size() == 1 &&
            compare_lists(r.passes[1].jobs[0], decoded, &diff),
        "the ring holds the second pass: %s", diff.c_str());
  // Bin (1, 0) lists only the second pass's triangle and bin (0, 0) nothing
  CHECK(decoded.bins.size() == 4 && decoded.bins[0].entries.empty() &&
            decoded.bins[1].entries.size() == 1 && decoded.bins[1].entries[0].state.draw_id == 2,
        "second pass lists");
}

// Bin orders and tile skipping from the examples of the list and tile sections

static void test_bin_order() {
  PassState pass = basic_pass(100, 40);
  pass.tile_order = ORDER_MORTON;
  const std::vector<std::pair<uint32_t, uint32_t>> morton = {{0, 0}, {1, 0}, {0, 1}, {1, 1},
                                                             {2, 0}, {3, 0}, {2, 1}, {3, 1}};
  CHECK(bin_grid(pass).order == morton, "Morton order of a 100x40 area");

  pass.tile_order = ORDER_SERPENTINE;
  const std::vector<std::pair<uint32_t, uint32_t>> serpentine = {{0, 0}, {1, 0}, {2, 0}, {3, 0},
                                                                 {3, 1}, {2, 1}, {1, 1}, {0, 1}};
  CHECK(bin_grid(pass).order == serpentine, "serpentine order of a 100x40 area");

  // 4x4 super-tiles of a 160x96 area (5 x 3 bins): the second super-tile holds only x = 4
  pass = basic_pass(160, 96);
  pass.tile_order = ORDER_MORTON;
  const BinGrid grid = bin_grid(pass);
  CHECK(grid.order.size() == 15 && grid.order[12] == std::make_pair(4u, 0u) &&
            grid.order[13] == std::make_pair(4u, 1u) && grid.order[14] == std::make_pair(4u, 2u),
        "Morton order skips bins outside the grid");

  // A 40x40 area in 16x16 tiles has 3 x 3 tiles, bin (1, 1) only tile (2, 2)
  Scene scene;
  SceneBuilder b(scene);
  pass = basic_pass(40, 40);
  pass.tile_size = TILE_16X16;
  b.pass_begin(pass);
  b.draw_state(basic_state(40, 40, 1));
  b.draw(TOPO_TRI_LIST, {at_pixel(0, 0, 0, 40, 40), at_pixel(1, 200, 0, 40, 40),
                         at_pixel(2, 0, 200, 40, 40)});
  b.pass_end();
  Memory mem;
  Model model(mem);
  const RunResult r = model.run(scene);
  CHECK(r.counters[CNT_TILES] == 9, "tiles of a 40x40 area in 16x16 tiles: %u",
        r.counters[CNT_TILES]);
}

// Empty tiles of the last render, by the decision table of the tile section: tile 1 of a
// 64x32 area gets no primitive

static void test_empty_tiles() {
  const uint32_t width = 64;
  const uint32_t height = 32;
  auto run = [&](bool msaa4, uint8_t load_op, Memory* mem, PassState* used) {
    Scene scene;
    scene.memory = Memory(77);
    SceneBuilder b(scene);
    PassState pass = basic_pass(width, height);
    pass.msaa4 = msaa4;
    pass.target[0].load_op = load_op;
    pass.target[0].ms_base = 0x20000000;
    pass.depth.enable = true;
    pass.depth.load_op = LOAD_CLEAR;
    pass.depth.store_op = DEPTH_STORE_STORE;
    pass.depth.clear_depth = 0x123456;
    pass.depth.clear_stencil = 0x78;
    pass.depth.base = 0x30000000;
    pass.depth.ms_base = 0x38000000;
    pass.depth.pitch = 256;
    b.pass_begin(pass);
    b.draw_state(basic_state(width, height, 1));
    b.draw(TOPO_TRI_LIST, {at_pixel(0, 2, 2, width, height), at_pixel(1, 20, 2, width, height),
                           at_pixel(2, 2, 20, width, height)});
    b.pass_end();
    Model model(*mem);
    model.run(scene);
    *used = pass;
  };
  const Memory initial(77);
  auto count_tile1 = [&](const Memory& mem, const PassState& pass, auto expected) {
    unsigned wrong = 0;
    for (uint32_t y = 0; y < height; y++) {
      for (uint32_t x = 32; x < width; x++) {
        const uint64_t addr = pass.target[0].base + y * pass.target[0].pitch + 4 * x;
        wrong += mem.read32(addr) != expected(x, y) ? 1 : 0;
      }
    }
    return wrong;
  };

  Memory mem;
  PassState pass;
  run(false, LOAD_CLEAR, &mem, &pass);
  CHECK(count_tile1(mem, pass, [](uint32_t, uint32_t) { return 0x11223344u; }) == 0,
        "cleared empty tile stores its clear colour");
  CHECK(mem.read32(pass.depth.base + 5 * 256 + 4 * 40) == 0x78123456u, "and its clear depth");

  mem = Memory();
  run(false, LOAD_LOAD, &mem, &pass);
  CHECK(count_tile1(mem, pass, [&](uint32_t x, uint32_t y) {
          return initial.read32(pass.target[0].base + y * pass.target[0].pitch + 4 * x);
        }) == 0,
        "loaded single-sample empty tile is left alone");

  // 4x with a loaded target: each pixel is the rounded mean of its four stored samples
  mem = Memory();
  run(true, LOAD_LOAD, &mem, &pass);
  CHECK(count_tile1(mem, pass, [&](uint32_t x, uint32_t y) {
          uint32_t out = 0;
          for (unsigned c = 0; c < 4; c++) {
            uint32_t sum = 2;
            for (unsigned k = 0; k < 4; k++) {
              const uint64_t addr =
                  pass.target[0].ms_base + y * 4 * pass.target[0].pitch + 16 * x + 4 * k;
              sum += (initial.read32(addr) >> (8 * c)) & 0xFF;
            }
            out |= (sum / 4) << (8 * c);
          }
          return out;
        }) == 0,
        "4x empty tile resolves its loaded samples");
}

int main() {
  test_fp32();
  test_packing();
  test_assembly();
  test_full_screen_quad();
  test_top_left();
  test_shared_edges(false, TILE_32X32, ORDER_ROW_MAJOR);
  test_shared_edges(true, TILE_16X16, ORDER_MORTON);
  test_shared_edges(true, TILE_32X16, ORDER_SERPENTINE);
  test_random_coverage(false, TILE_32X32);
  test_random_coverage(true, TILE_32X16);
  test_random_coverage(true, TILE_16X16);
  test_blend();
  test_depth();
  test_group_count();
  test_late_blocks();
  test_fetch_errors();
  test_shared_ring();
  test_bin_order();
  test_empty_tiles();
  test_far_plane();
  test_errors();
  test_partial();
  test_allocation();
  test_homogeneous_triples();
  test_homogeneous_cube(false);
  test_homogeneous_cube(true);
  std::printf("model_selftest: %d checks, %d failed: %s\n", checks, failures,
              failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
