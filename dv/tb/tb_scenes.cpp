// Scenes of the top-level tests
#include "tb_scenes.h"

#include <algorithm>
#include <cmath>
#include <functional>
#include <limits>

#include "dm_fp32.h"

namespace tb {

static constexpr uint32_t kRestart = 0xFFFFFFFFu;

static uint32_t align64(uint64_t bytes) { return uint32_t((bytes + 63) / 64 * 64); }

uint32_t min_ring_size(uint32_t width, uint32_t height) {
  const uint64_t bins = uint64_t((width + 31) / 32) * ((height + 31) / 32);
  return uint32_t((bins + 7) / 8 * 64 + 192 + 64 * bins);
}

dm::PassState rgba8_pass(Random& random, unsigned n, uint32_t width, uint32_t height) {
  dm::PassState p;
  p.width = width;
  p.height = height;
  p.tile_size = dm::TILE_32X32;
  p.tile_order = dm::ORDER_ROW_MAJOR;
  p.ring_base = kRingBase + n * kRingStride;
  p.ring_size = 0x800000;
  dm::TargetConfig& t = p.target[0];
  t.enable = true;
  t.format = dm::FMT_RGBA8;
  t.load_op = dm::LOAD_CLEAR;
  t.store_op = dm::STORE_RESOLVE;
  t.base = kTargetBase + n * kTargetStride;
  t.pitch = align64(uint64_t(width) * 4);
  t.clear_color = random.next() & 0xFFFFFFFFu;
  return p;
}

void add_depth(dm::PassState& p, unsigned n, uint32_t clear_depth) {
  p.depth.enable = true;
  p.depth.load_op = dm::LOAD_CLEAR;
  p.depth.store_op = dm::DEPTH_STORE_STORE;
  p.depth.clear_depth = clear_depth;
  p.depth.clear_stencil = 0;
  p.depth.base = kDepthBase + n * kTargetStride;
  p.depth.pitch = align64(uint64_t(p.width) * 4);
  p.depth.ms_base = kDepthBase + n * kTargetStride + 0x02000000ull;
}

dm::DrawState plain_state(uint32_t width, uint32_t height, uint16_t draw_id) {
  dm::DrawState s;
  s.fe = dm::viewport_state(width, height);
  s.fe.cull_mode = dm::CULL_NONE;
  s.fe.front_face = dm::FRONT_CW;
  s.be.draw_id = draw_id;
  for (dm::BlendTarget& b : s.be.blend) b.write_mask = 0xF;
  s.be.depth_func = dm::CMP_ALWAYS;
  return s;
}

static uint16_t half(double value) { return dm::fp::float_to_half(float(value)); }

void random_blend(Random& random, dm::DrawState& state, bool depth, unsigned target) {
  dm::BlendTarget& b = state.be.blend[target];
  b.enable = true;
  switch (random.below(8)) {
    case 0:  // over
      b.src_rgb = dm::BF_SRC_ALPHA;
      b.dst_rgb = dm::BF_ONE_MINUS_SRC_ALPHA;
      b.src_alpha = dm::BF_ONE;
      b.dst_alpha = dm::BF_ONE_MINUS_SRC_ALPHA;
      break;
    case 1:  // additive
      b.src_rgb = b.dst_rgb = b.src_alpha = b.dst_alpha = dm::BF_ONE;
      break;
    case 2:
      b.src_rgb = dm::BF_SRC_COLOR;
      b.dst_rgb = dm::BF_DST_COLOR;
      b.eq_rgb = dm::BEQ_SUBTRACT;
      b.src_alpha = dm::BF_ONE;
      b.dst_alpha = dm::BF_ONE;
      b.eq_alpha = dm::BEQ_REVERSE_SUBTRACT;
      break;
    case 3:
      b.eq_rgb = random.chance(0.5) ? dm::BEQ_MIN : dm::BEQ_MAX;
      b.eq_alpha = random.chance(0.5) ? dm::BEQ_MIN : dm::BEQ_MAX;
      break;
    case 4:
      b.src_rgb = dm::BF_CONSTANT_COLOR;
      b.dst_rgb = dm::BF_ONE_MINUS_CONSTANT_ALPHA;
      b.src_alpha = dm::BF_CONSTANT_ALPHA;
      b.dst_alpha = dm::BF_ONE_MINUS_DST_ALPHA;
      break;
    case 5:
      b.src_rgb = dm::BF_SRC_ALPHA_SATURATE;
      b.dst_rgb = dm::BF_ONE_MINUS_DST_COLOR;
      b.src_alpha = dm::BF_DST_ALPHA;
      b.dst_alpha = dm::BF_SRC_ALPHA;
      break;
    case 6:  // blending off
      b.enable = false;
      break;
    default:
      b.src_rgb = uint8_t(random.below(16));
      b.dst_rgb = uint8_t(random.below(16));
      b.eq_rgb = uint8_t(random.below(8));
      b.src_alpha = uint8_t(random.below(16));
      b.dst_alpha = uint8_t(random.below(16));
      b.eq_alpha = uint8_t(random.below(8));
      break;
  }
  b.write_mask = random.chance(0.7) ? 0xF : uint8_t(1 + random.below(15));
  uint64_t constant = 0;
  for (unsigned c = 0; c < 4; c++) constant |= uint64_t(half(random.uniform())) << (16 * c);
  state.be.blend_constant = constant;
  if (depth) {
    static const uint8_t funcs[] = {dm::CMP_LESS, dm::CMP_LEQUAL, dm::CMP_GREATER, dm::CMP_ALWAYS,
                                    dm::CMP_NOTEQUAL, dm::CMP_GEQUAL};
    state.be.depth_test = random.chance(0.8);
    state.be.depth_write = random.chance(0.7);
    state.be.depth_func = funcs[random.below(6)];
  }
}

dm::Vertex vertex_at(uint32_t index, double x, double y, uint32_t width, uint32_t height, float z,
                     float w) {
  const double half_w = width / 2.0;
  const double half_h = height / 2.0;
  dm::Vertex v;
  v.index = index;
  v.x = float((x - half_w) / half_w) * w;
  v.y = float((half_h - y) / half_h) * w;
  v.z = z * w;
  v.w = w;
  return v;
}

std::vector<dm::Vertex> grid_mesh(Random& random, uint32_t width, uint32_t height,
                                  unsigned cells_x, unsigned cells_y, uint32_t first_index,
                                  float z) {
  std::vector<dm::Vertex> grid;
  for (unsigned j = 0; j <= cells_y; j++) {
    for (unsigned i = 0; i <= cells_x; i++) {
      double x = double(i) * width / cells_x;
      double y = double(j) * height / cells_y;
      // Up to a fifth of a cell each way, so every cell stays convex and no triangle folds over
      if (i > 0 && i < cells_x) x += (random.uniform() - 0.5) * 0.4 * width / cells_x;
      if (j > 0 && j < cells_y) y += (random.uniform() - 0.5) * 0.4 * height / cells_y;
      const float depth = z < 0 ? float(0.1 + 0.8 * random.uniform()) : z;
      grid.push_back(vertex_at(first_index + j * (cells_x + 1) + i, x, y, width, height, depth));
    }
  }
  std::vector<std::array<unsigned, 3>> triangles;
  for (unsigned j = 0; j < cells_y; j++) {
    for (unsigned i = 0; i < cells_x; i++) {
      const unsigned a = j * (cells_x + 1) + i;
      const unsigned b = a + 1;
      const unsigned c = a + cells_x + 1;
      const unsigned d = c + 1;
      if (random.chance(0.5)) {
        triangles.push_back({a, b, d});
        triangles.push_back({a, d, c});
      } else {
        triangles.push_back({a, b, c});
        triangles.push_back({b, d, c});
      }
    }
  }
  for (size_t k = triangles.size(); k > 1; k--) {
    std::swap(triangles[k - 1], triangles[random.below(uint32_t(k))]);
  }
  std::vector<dm::Vertex> out;
  for (const auto& t : triangles) {
    for (unsigned v : t) out.push_back(grid[v]);
  }
  return out;
}

std::vector<dm::Vertex> random_triangles(Random& random, uint32_t width, uint32_t height,
                                         unsigned count, double max_size, uint32_t first_index) {
  std::vector<dm::Vertex> out;
  for (unsigned k = 0; k < count; k++) {
    const double size = std::exp(std::log(2.0) + random.uniform() * std::log(max_size / 2.0));
    const double cx = (random.uniform() * 1.1 - 0.05) * width;
    const double cy = (random.uniform() * 1.1 - 0.05) * height;
    for (unsigned v = 0; v < 3; v++) {
      const double x = cx + (random.uniform() - 0.5) * size;
      const double y = cy + (random.uniform() - 0.5) * size;
      const float z = float(0.05 + 0.9 * random.uniform());
      out.push_back(vertex_at(first_index + 3 * k + v, x, y, width, height, z));
    }
  }
  return out;
}

// Directed scenes

TestScene scene_triangle(Random& random) {
  TestScene t;
  t.scene.name = "triangle";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 128, h = 96;
  b.pass_begin(rgba8_pass(random, 0, w, h));
  b.draw_state(plain_state(w, h, 1));
  auto at = [&](uint32_t index, double x0, double y0) {
    return vertex_at(index, (x0 + 0.4 * random.uniform()) * w, (y0 + 0.4 * random.uniform()) * h,
                     w, h, float(0.1 + 0.8 * random.uniform()));
  };
  b.draw(dm::TOPO_TRI_LIST, {at(0, 0.0, 0.0), at(1, 0.6, 0.1), at(2, 0.2, 0.6)});
  b.pass_end();
  return t;
}

TestScene scene_quad(Random& random) {
  TestScene t;
  t.scene.name = "quad";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 320, h = 240;
  b.pass_begin(rgba8_pass(random, 0, w, h));
  b.draw_state(plain_state(w, h, 1));
  const dm::Vertex v0 = vertex_at(0, 0, 0, w, h), v1 = vertex_at(1, w, 0, w, h);
  const dm::Vertex v2 = vertex_at(2, 0, h, w, h), v3 = vertex_at(3, w, h, w, h);
  b.draw(dm::TOPO_TRI_LIST, {v0, v1, v2, v2, v1, v3});
  b.pass_end();
  t.options.meshes.push_back({1, w, h, 0, 0, w, h, 1});
  return t;
}

TestScene scene_mesh(Random& random) {
  TestScene t;
  t.scene.name = "mesh";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 256, h = 192;
  b.pass_begin(rgba8_pass(random, 0, w, h));
  b.draw_state(plain_state(w, h, 1));
  b.draw(dm::TOPO_TRI_LIST, grid_mesh(random, w, h, 8, 6, 0, -1.0f));
  dm::DrawState over = plain_state(w, h, 2);
  over.be.blend[0].enable = true;
  over.be.blend[0].src_rgb = dm::BF_SRC_ALPHA;
  over.be.blend[0].dst_rgb = dm::BF_ONE_MINUS_SRC_ALPHA;
  b.draw_state(over);
  b.draw(dm::TOPO_TRI_LIST, grid_mesh(random, w, h, 5, 4, 100, -1.0f));
  b.pass_end();
  t.options.meshes.push_back({1, w, h, 0, 0, w, h, 1});
  t.options.meshes.push_back({2, w, h, 0, 0, w, h, 1});
  return t;
}

TestScene scene_strips(Random& random) {
  TestScene t;
  t.scene.name = "strips";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 256, h = 256;
  b.pass_begin(rgba8_pass(random, 0, w, h));

  // Rows of a jittered grid as strips, one restart between rows: a closed mesh
  const unsigned columns = 6, rows = 4;
  std::vector<dm::Vertex> grid;
  for (unsigned j = 0; j <= rows; j++) {
    for (unsigned i = 0; i <= columns; i++) {
      double x = double(i) * w / columns, y = double(j) * h / rows;
      if (i > 0 && i < columns) x += (random.uniform() - 0.5) * 0.4 * w / columns;
      if (j > 0 && j < rows) y += (random.uniform() - 0.5) * 0.4 * h / rows;
      grid.push_back(vertex_at(1000 + j * (columns + 1) + i, x, y, w, h,
                               float(0.2 + 0.6 * random.uniform())));
    }
  }
  std::vector<dm::Vertex> strip;
  for (unsigned r = 0; r < rows; r++) {
    if (r > 0) strip.push_back(vertex_at(kRestart, 0, 0, w, h));
    for (unsigned i = 0; i <= columns; i++) {
      strip.push_back(grid[r * (columns + 1) + i]);
      strip.push_back(grid[(r + 1) * (columns + 1) + i]);
    }
  }
  b.draw_state(plain_state(w, h, 1));
  b.draw(dm::TOPO_TRI_STRIP, strip, true, kRestart);
  t.options.meshes.push_back({1, w, h, 0, 0, w, h, 1});

  // Two fans over convex polygons, split by a restart
  dm::DrawState over = plain_state(w, h, 2);
  over.be.blend[0].enable = true;
  over.be.blend[0].src_rgb = dm::BF_SRC_ALPHA;
  over.be.blend[0].dst_rgb = dm::BF_ONE_MINUS_SRC_ALPHA;
  b.draw_state(over);
  std::vector<dm::Vertex> fans;
  uint32_t index = 2000;
  const double centres[2][3] = {{70, 80, 55}, {175, 170, 70}};
  for (unsigned f = 0; f < 2; f++) {
    if (f > 0) fans.push_back(vertex_at(0xFFFFFFF0u, 0, 0, w, h));
    const double cx = centres[f][0], cy = centres[f][1], radius = centres[f][2];
    fans.push_back(vertex_at(index++, cx, cy, w, h));
    const unsigned rim = 9;
    const uint32_t first_rim = index;
    for (unsigned k = 0; k <= rim; k++) {
      const double angle = 2 * M_PI * (k % rim) / rim + 0.1 * f;
      const dm::Vertex v = vertex_at(k == rim ? first_rim : index++, cx + radius * std::cos(angle),
                                     cy + radius * std::sin(angle), w, h);
      fans.push_back(v);
    }
  }
  b.draw(dm::TOPO_TRI_FAN, fans, true, 0xFFFFFFF0u);
  t.options.meshes.push_back({2, w, h, 0, 0, 0, 0, 1});

  // A list with restarts that cut unfinished triangles
  dm::DrawState add = plain_state(w, h, 3);
  add.be.blend[0].enable = true;
  add.be.blend[0].src_rgb = add.be.blend[0].dst_rgb = dm::BF_ONE;
  b.draw_state(add);
  std::vector<dm::Vertex> list;
  auto corner = [&](double x, double y) { return vertex_at(index++, x, y, w, h); };
  const dm::Vertex cut = vertex_at(7, 0, 0, w, h);
  list = {corner(10, 10),  corner(120, 20),  corner(30, 140), corner(200, 200), corner(250, 90),
          cut,             corner(130, 130), corner(250, 130), corner(190, 250), corner(5, 250),
          cut,             corner(60, 180),  corner(160, 60),  corner(100, 240)};
  b.draw(dm::TOPO_TRI_LIST, list, true, 7);

  // A strip whose vertex matches the restart index while restart is off
  b.draw_state(plain_state(w, h, 4));
  std::vector<dm::Vertex> plain;
  for (unsigned k = 0; k < 7; k++) {
    const uint32_t id = k == 3 ? kRestart : index++;
    plain.push_back(vertex_at(id, 20 + 30 * k, k % 2 ? 60 : 20, w, h));
  }
  b.draw(dm::TOPO_TRI_STRIP, plain, false, kRestart);

  // Topology 3 and too few vertices build nothing
  b.draw(3, {corner(1, 1), corner(50, 1), corner(1, 50), corner(9, 9)});
  b.draw(dm::TOPO_TRI_STRIP, {corner(1, 1), corner(50, 1)});
  b.draw(dm::TOPO_TRI_FAN, {corner(1, 1)});
  b.pass_end();
  return t;
}

TestScene scene_draws(Random& random) {
  TestScene t;
  t.scene.name = "draws";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 192, h = 160;
  dm::PassState pass = rgba8_pass(random, 0, w, h);
  add_depth(pass, 0);
  b.pass_begin(pass);
  uint32_t index = 0;
  for (uint16_t d = 1; d <= 6; d++) {
    dm::DrawState state = plain_state(w, h, d);
    random_blend(random, state, true);
    if (d == 1) {
      state.be.blend[0].enable = false;
      state.be.depth_test = true;
      state.be.depth_write = true;
      state.be.depth_func = dm::CMP_LESS;
    }
    if (d == 3) {
      // Stencil written where drawn, then tested by draw 5
      state.be.stencil_enable = true;
      state.be.stencil_front = {0xFF, 0xFF, uint8_t(1 + random.below(200)), dm::SOP_REPLACE,
                                dm::SOP_INCR_SAT, dm::SOP_KEEP, dm::CMP_ALWAYS};
      state.be.stencil_back = state.be.stencil_front;
      state.be.stencil_back.zpass_op = dm::SOP_INVERT;
    }
    if (d == 5) {
      state.be.stencil_enable = true;
      state.be.stencil_front = {0x0F, 0xFF, 0, dm::SOP_INCR_WRAP, dm::SOP_DECR_WRAP, dm::SOP_ZERO,
                                dm::CMP_NOTEQUAL};
      state.be.stencil_back = state.be.stencil_front;
      state.be.stencil_back.func = dm::CMP_EQUAL;
    }
    b.draw_state(state);
    b.draw(dm::TOPO_TRI_LIST, random_triangles(random, w, h, 12, 140, index));
    index += 1000;
  }
  b.pass_end();
  return t;
}

TestScene scene_orders(Random& random) {
  TestScene t;
  t.scene.name = "orders";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  struct Shape {
    uint32_t w, h;
    uint8_t size, order;
  };
  const Shape shapes[] = {{136, 72, dm::TILE_32X32, dm::ORDER_ROW_MAJOR},
                          {104, 72, dm::TILE_32X16, dm::ORDER_SERPENTINE},
                          {72, 104, dm::TILE_16X16, dm::ORDER_MORTON},
                          {168, 136, dm::TILE_32X32, dm::ORDER_MORTON},
                          {104, 40, dm::TILE_32X16, dm::ORDER_MORTON},
                          {136, 48, dm::TILE_16X16, dm::ORDER_SERPENTINE}};
  uint16_t draw_id = 1;
  unsigned n = 0;
  for (const Shape& s : shapes) {
    dm::PassState pass = rgba8_pass(random, n, s.w, s.h);
    pass.tile_size = s.size;
    pass.tile_order = s.order;
    b.pass_begin(pass);
    b.draw_state(plain_state(s.w, s.h, draw_id));
    b.draw(dm::TOPO_TRI_LIST, grid_mesh(random, s.w, s.h, 5, 4, 0, -1.0f));
    t.options.meshes.push_back({draw_id, s.w, s.h, 0, 0, s.w, s.h, 1});
    draw_id++;
    dm::DrawState blended = plain_state(s.w, s.h, draw_id++);
    random_blend(random, blended, false);
    b.draw_state(blended);
    b.draw(dm::TOPO_TRI_LIST, random_triangles(random, s.w, s.h, 6, 80, 500));
    b.pass_end();
    n++;
  }
  return t;
}

TestScene scene_hd(Random& random) {
  TestScene t;
  t.scene.name = "hd";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 1920, h = 1080;
  // Loaded rather than cleared, so only tiles with geometry are read and stored
  dm::PassState pass = rgba8_pass(random, 0, w, h);
  pass.target[0].load_op = dm::LOAD_LOAD;
  b.pass_begin(pass);
  dm::DrawState over = plain_state(w, h, 1);
  over.be.blend[0].enable = true;
  over.be.blend[0].src_rgb = dm::BF_SRC_ALPHA;
  over.be.blend[0].dst_rgb = dm::BF_ONE_MINUS_SRC_ALPHA;
  b.draw_state(over);
  b.draw(dm::TOPO_TRI_LIST, random_triangles(random, w, h, 30, 160, 100));
  dm::DrawState small = plain_state(w, h, 2);
  random_blend(random, small, false);
  b.draw_state(small);
  b.draw(dm::TOPO_TRI_LIST, random_triangles(random, w, h, 25, 12, 1000));
  // The last row and column of bins are partly outside the area
  b.draw_state(plain_state(w, h, 3));
  b.draw(dm::TOPO_TRI_LIST, {vertex_at(0, 1900, 1030, w, h), vertex_at(1, 1930, 1075, w, h),
                             vertex_at(2, 1870, 1090, w, h)});
  b.pass_end();
  return t;
}

TestScene scene_uhd(Random& random) {
  TestScene t;
  t.scene.name = "uhd";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 3840, h = 2160;
  // Loaded rather than cleared, so only tiles with geometry are read and stored
  dm::PassState pass = rgba8_pass(random, 0, w, h);
  pass.target[0].load_op = dm::LOAD_LOAD;
  pass.tile_order = dm::ORDER_MORTON;
  b.pass_begin(pass);
  dm::DrawState state = plain_state(w, h, 1);
  random_blend(random, state, false);
  b.draw_state(state);
  b.draw(dm::TOPO_TRI_LIST, random_triangles(random, w, h, 35, 200, 0));
  b.pass_end();
  return t;
}

TestScene scene_slivers(Random& random) {
  TestScene t;
  t.scene.name = "slivers";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 256, h = 256;
  b.pass_begin(rgba8_pass(random, 0, w, h));
  auto v = [&](uint32_t index, double x, double y) { return vertex_at(index, x, y, w, h); };
  auto over = [&](uint16_t draw_id) {
    dm::DrawState s = plain_state(w, h, draw_id);
    s.be.blend[0].enable = true;
    s.be.blend[0].src_rgb = dm::BF_SRC_ALPHA;
    s.be.blend[0].dst_rgb = dm::BF_ONE_MINUS_SRC_ALPHA;
    return s;
  };

  // Shared edge on the tile edge x = 32, between pixel centres
  b.draw_state(over(1));
  b.draw(dm::TOPO_TRI_LIST, {v(0, 32, 0), v(1, 32, 256), v(2, 31.25, 128), v(0, 32, 0),
                             v(3, 32.75, 128), v(1, 32, 256)});
  t.options.meshes.push_back({1, w, h, 0, 0, 0, 0, 1});

  // Shared edge through the pixel centres of column 63, next to the tile edge
  b.draw_state(over(2));
  b.draw(dm::TOPO_TRI_LIST, {v(0, 63.5, 2), v(1, 63.5, 250), v(2, 62.75, 128), v(0, 63.5, 2),
                             v(3, 64.25, 128), v(1, 63.5, 250)});
  t.options.meshes.push_back({2, w, h, 63, 2, 64, 250, 1});

  // Shared edge through the centres of row 95, along the tile edge y = 96
  b.draw_state(over(3));
  b.draw(dm::TOPO_TRI_LIST, {v(0, 0, 95.5), v(1, 256, 95.5), v(2, 128, 94.875), v(0, 0, 95.5),
                             v(3, 128, 96.125), v(1, 256, 95.5)});
  t.options.meshes.push_back({3, w, h, 0, 95, 256, 96, 1});

  // Long diagonal slivers sharing the diagonal through pixel centres
  b.draw_state(over(4));
  b.draw(dm::TOPO_TRI_LIST, {v(0, 0, 0), v(1, 256, 256), v(2, 256, 254.5), v(0, 0, 0),
                             v(3, 254.5, 256), v(1, 256, 256)});
  t.options.meshes.push_back({4, w, h, 0, 0, 0, 0, 1});

  // Slivers one subpixel thick along tile edges, and a zero-area one on x = 64
  b.draw_state(over(5));
  const double step = 1.0 / 256;
  b.draw(dm::TOPO_TRI_LIST, {v(0, 0, 128), v(1, 256, 128), v(2, 128, 128 + step), v(3, 96, 0),
                             v(4, 96 + step, 256), v(5, 96, 256), v(6, 64, 0), v(7, 64, 100),
                             v(8, 64, 256), v(9, 160.5, 0), v(10, 160.5 + step, 0),
                             v(11, 160.5, 256)});
  b.pass_end();
  return t;
}

TestScene scene_discard_order(Random& random) {
  TestScene t;
  t.scene.name = "discard_order";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 64, h = 64;
  b.pass_begin(rgba8_pass(random, 0, w, h));
  b.draw_state(plain_state(w, h, 1));
  b.draw(dm::TOPO_TRI_LIST, {vertex_at(0, 0, 0, w, h), vertex_at(1, 64, 0, w, h),
                             vertex_at(2, 0, 64, w, h), vertex_at(2, 0, 64, w, h),
                             vertex_at(1, 64, 0, w, h), vertex_at(3, 64, 64, w, h)});
  dm::DrawState state = plain_state(w, h, 2);
  state.be.may_discard = true;
  state.be.blend[0].enable = true;
  state.be.blend[0].src_rgb = dm::BF_SRC_ALPHA;
  state.be.blend[0].dst_rgb = dm::BF_ONE_MINUS_SRC_ALPHA;
  state.be.blend[0].src_alpha = dm::BF_ONE;
  state.be.blend[0].dst_alpha = dm::BF_DST_ALPHA;
  b.draw_state(state);
  std::vector<dm::Vertex> layers;
  for (uint32_t k = 0; k < 8; k++) {
    const double shift = 3.0 * k;
    layers.push_back(vertex_at(10 * k, -20 + shift, -10, w, h));
    layers.push_back(vertex_at(10 * k + 1, 90 - shift, 8 + shift, w, h));
    layers.push_back(vertex_at(10 * k + 2, 10 + shift, 90, w, h));
  }
  b.draw(dm::TOPO_TRI_LIST, layers);
  b.pass_end();
  return t;
}

TestScene scene_blend_order(Random& random) {
  TestScene t;
  t.scene.name = "blend_order";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 64, h = 64;
  dm::PassState pass = rgba8_pass(random, 0, w, h);
  pass.tile_size = uint8_t(random.below(3));
  b.pass_begin(pass);
  dm::DrawState over = plain_state(w, h, 1);
  dm::BlendTarget& blend = over.be.blend[0];
  blend.enable = true;
  blend.src_rgb = dm::BF_SRC_ALPHA;
  blend.dst_rgb = dm::BF_ONE_MINUS_SRC_ALPHA;
  blend.src_alpha = dm::BF_ONE;
  blend.dst_alpha = dm::BF_ONE_MINUS_SRC_ALPHA;
  b.draw_state(over);

  // Corners in opposite regions of the area, so the two triangles share its middle
  auto at = [&](uint32_t index, double x0, double y0, double x1, double y1) {
    return vertex_at(index, x0 + (x1 - x0) * random.uniform(), y0 + (y1 - y0) * random.uniform(),
                     w, h, float(0.1 + 0.8 * random.uniform()));
  };
  b.draw(dm::TOPO_TRI_LIST, {at(0, 0, 0, 16, 16), at(1, 52, 0, 64, 20), at(2, 4, 52, 24, 64),
                             at(3, 48, 44, 64, 64), at(4, 0, 36, 12, 56), at(5, 40, 0, 60, 10)});
  b.pass_end();
  return t;
}

TestScene scene_w_zero(Random& random) {
  TestScene t;
  t.scene.name = "w_zero";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 128, h = 128;
  b.pass_begin(rgba8_pass(random, 0, w, h));
  b.draw_state(plain_state(w, h, 1));
  dm::Vertex zero;
  zero.index = kWZeroVertex;
  zero.x = 0.25f;
  zero.y = -0.5f;
  zero.z = 0.0f;
  zero.w = 0.0f;
  b.draw(dm::TOPO_TRI_LIST, {vertex_at(0, 10, 10, w, h), vertex_at(1, 100, 20, w, h),
                             vertex_at(2, 30, 110, w, h), vertex_at(3, 20, 30, w, h),
                             vertex_at(4, 120, 60, w, h), zero, vertex_at(6, 60, 60, w, h),
                             vertex_at(7, 127, 127, w, h), vertex_at(8, 60, 127, w, h)});
  b.pass_end();
  return t;
}

TestScene scene_behind_eye(Random& random) {
  TestScene t;
  t.scene.name = "behind_eye";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 256, h = 256;
  b.pass_begin(rgba8_pass(random, 0, w, h));
  b.draw_state(plain_state(w, h, 1));
  // The third vertex is behind the eye (w < 0); the triangle spans the whole screen
  dm::Vertex behind;
  behind.index = kBehindEyeVertex;
  behind.x = 0.1f;
  behind.y = 2.0f;
  behind.z = -0.5f;
  behind.w = -1.0f;
  dm::Vertex left = vertex_at(0, -40, 300, w, h, 0.5f, 2.0f);
  dm::Vertex right = vertex_at(1, 300, 280, w, h, 0.5f, 2.0f);
  b.draw(dm::TOPO_TRI_LIST, {left, right, behind, vertex_at(3, 20, 20, w, h),
                             vertex_at(4, 200, 40, w, h), vertex_at(5, 90, 230, w, h)});
  b.pass_end();
  return t;
}

TestScene scene_nan(Random& random) {
  TestScene t;
  t.scene.name = "nan";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 128, h = 128;
  b.pass_begin(rgba8_pass(random, 0, w, h));
  b.draw_state(plain_state(w, h, 1));
  const float nan = std::numeric_limits<float>::quiet_NaN();
  const float inf = std::numeric_limits<float>::infinity();
  std::vector<dm::Vertex> list;
  uint32_t index = 0;
  for (unsigned k = 0; k < 5; k++) {
    std::vector<dm::Vertex> tri = {vertex_at(index, 10 + 20 * k, 5, w, h),
                                   vertex_at(index + 1, 120, 40 + 10 * k, w, h),
                                   vertex_at(index + 2, 5, 100 + 5 * k, w, h)};
    index += 3;
    dm::Vertex& bad = tri[k % 3];
    switch (k) {
      case 0: bad.x = nan; break;
      case 1: bad.w = inf; break;
      case 2: bad.y = -inf; break;
      case 3: bad.z = nan; break;
      default: break;  // a normal triangle between them
    }
    list.insert(list.end(), tri.begin(), tri.end());
  }
  b.draw(dm::TOPO_TRI_LIST, list);
  b.pass_end();
  return t;
}

TestScene scene_ring_exhausted(Random& random, bool msaa4) {
  TestScene t;
  t.scene.name = msaa4 ? "ring_exhausted_msaa" : "ring_exhausted";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = msaa4 ? 96 : 128, h = msaa4 ? 64 : 96;
  for (unsigned n = 0; n < 2; n++) {
    dm::PassState pass = rgba8_pass(random, n, w, h);
    pass.ring_size = min_ring_size(w, h) + 64 * (12 + 8 * n);
    pass.partial_irq_en = n == 0;
    pass.msaa4 = msaa4;
    pass.target[0].ms_base = pass.target[0].base + 0x01000000ull;
    add_depth(pass, n);
    pass.depth.store_op = dm::DEPTH_STORE_DISCARD;
    b.pass_begin(pass);
    uint32_t index = 0;
    for (uint16_t d = 0; d < 5; d++) {
      dm::DrawState state = plain_state(w, h, uint16_t(10 * n + d + 1));
      random_blend(random, state, true);
      b.draw_state(state);
      // The first draw covers every tile, so that later tiles are touched before the flush
      if (d == 0) {
        b.draw(dm::TOPO_TRI_LIST, grid_mesh(random, w, h, 4, 3, index, -1.0f));
      } else {
        b.draw(dm::TOPO_TRI_LIST,
               random_triangles(random, w, h, msaa4 ? 7 : 10, d == 2 ? 120 : 40, index));
      }
      index += 1000;
    }
    b.pass_end();
  }
  return t;
}

TestScene scene_msaa(Random& random) {
  TestScene t;
  t.scene.name = "msaa";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 160, h = 128;
  for (unsigned n = 0; n < 2; n++) {
    dm::PassState pass = rgba8_pass(random, n, w, h);
    pass.msaa4 = true;
    pass.tile_size = n == 0 ? dm::TILE_32X32 : dm::TILE_16X16;
    pass.target[0].store_op = dm::STORE_BOTH;
    pass.target[0].ms_base = pass.target[0].base + 0x01000000ull;
    if (n == 1) pass.target[0].load_op = dm::LOAD_LOAD;
    add_depth(pass, n);
    b.pass_begin(pass);
    b.draw_state(plain_state(w, h, uint16_t(10 * n + 1)));
    b.draw(dm::TOPO_TRI_LIST, grid_mesh(random, w, h, 5, 4, 0, -1.0f));
    t.options.meshes.push_back({uint16_t(10 * n + 1), w, h, 0, 0, w, h, 4});
    for (uint16_t d = 2; d < 5; d++) {
      dm::DrawState state = plain_state(w, h, uint16_t(10 * n + d));
      random_blend(random, state, true);
      state.be.may_discard = d == 3;
      b.draw_state(state);
      b.draw(dm::TOPO_TRI_LIST, random_triangles(random, w, h, 12, 90, 1000 * d));
    }
    b.pass_end();
  }
  return t;
}

// Random scenes

static std::vector<dm::Vertex> random_topology(Random& random, uint32_t w, uint32_t h,
                                               uint8_t topology, unsigned triangles,
                                               double size, uint32_t first_index,
                                               bool restart, uint32_t restart_index) {
  std::vector<dm::Vertex> out;
  uint32_t index = first_index;
  auto point = [&](double x, double y) {
    const float z = float(0.05 + 0.9 * random.uniform());
    return vertex_at(index++, x, y, w, h, z);
  };
  if (topology == dm::TOPO_TRI_LIST) {
    out = random_triangles(random, w, h, triangles, size, first_index);
    if (restart) {
      // A restart somewhere, dropping an unfinished triangle
      const size_t at = 3 * random.below(triangles + 1);
      out.insert(out.begin() + long(at), vertex_at(restart_index, 0, 0, w, h));
      if (random.chance(0.5)) out.insert(out.begin() + long(at), point(w / 2.0, h / 2.0));
    }
    return out;
  }
  // Strips walk, fans turn around a centre
  double x = random.uniform() * w, y = random.uniform() * h;
  if (topology == dm::TOPO_TRI_FAN) out.push_back(point(x, y));
  double angle = random.uniform() * 2 * M_PI;
  for (unsigned k = 0; k < triangles + 2 - (topology == dm::TOPO_TRI_FAN ? 1 : 0); k++) {
    if (restart && k > 2 && random.chance(0.1)) {
      out.push_back(vertex_at(restart_index, 0, 0, w, h));
      if (topology == dm::TOPO_TRI_FAN) out.push_back(point(x, y));
    }
    if (topology == dm::TOPO_TRI_STRIP) {
      x += (random.uniform() - 0.3) * size;
      y += (random.uniform() - 0.5) * size;
      out.push_back(point(x, y));
    } else {
      angle += 0.3 + random.uniform();
      const double radius = size * (0.3 + random.uniform());
      out.push_back(point(x + radius * std::cos(angle), y + radius * std::sin(angle)));
    }
  }
  return out;
}

void random_target(Random& random, dm::PassState& pass, unsigned p, unsigned n) {
  static const uint8_t formats[] = {dm::FMT_RGBA8, dm::FMT_RGB10A2, dm::FMT_RGBA16F};
  dm::TargetConfig& t = pass.target[n];
  t.enable = true;
  t.format = formats[random.below(3)];
  t.load_op = uint8_t(random.below(3));
  t.base = kTargetBase + p * kTargetStride + n * 0x01000000ull;
  t.ms_base = t.base + 0x00400000ull;
  t.pitch = align64(uint64_t(pass.width) * dm::format_bytes(t.format));
  t.clear_color = random.next();
  if (t.format != dm::FMT_RGBA16F) t.clear_color &= 0xFFFFFFFFu;
  if (pass.msaa4) {
    t.store_op = uint8_t(dm::STORE_RESOLVE + random.below(3));
  } else {
    t.store_op = random.chance(0.5) ? dm::STORE_RESOLVE : dm::STORE_SAMPLES;
  }
}

static dm::StencilFace random_stencil_face(Random& random) {
  dm::StencilFace face;
  face.write_mask = random.chance(0.7) ? 0xFF : uint8_t(random.next());
  face.read_mask = random.chance(0.7) ? 0xFF : uint8_t(random.next());
  face.ref_value = uint8_t(random.below(4));
  face.zpass_op = uint8_t(random.below(8));
  face.zfail_op = uint8_t(random.below(8));
  face.fail_op = uint8_t(random.below(8));
  face.func = uint8_t(random.below(8));
  return face;
}

// A large triangle with one corner in each of three parts of the area, so that it covers pixel
// centres whatever the random draw
static std::vector<dm::Vertex> visible_triangle(Random& random, uint32_t w, uint32_t h,
                                                uint32_t first_index) {
  auto at = [&](double x0, double y0, uint32_t index) {
    return vertex_at(index, (x0 + 0.5 * random.uniform()) * w, (y0 + 0.5 * random.uniform()) * h,
                     w, h, float(0.02 + 0.45 * random.uniform()));
  };
  std::vector<dm::Vertex> out = {at(0.0, 0.0, first_index), at(0.5, 0.0, first_index + 1),
                                 at(0.25, 0.5, first_index + 2)};
  if (random.chance(0.5)) std::swap(out[1], out[2]);
  return out;
}

// Bytes per pixel over the targets against the tile buffer's limit for the tile size
static bool targets_fit(const dm::PassState& pass) {
  unsigned bytes = 0;
  for (const dm::TargetConfig& t : pass.target) bytes += t.enable ? dm::format_bytes(t.format) : 0;
  const unsigned limit = pass.tile_size == dm::TILE_32X32 ? 64
                         : pass.tile_size == dm::TILE_32X16 ? 128
                                                            : 256;
  return bytes * (pass.msaa4 ? 4 : 1) <= limit;
}

// Turns RGBA16F targets into RGBA8 from the last slot down until the tile holds them all
static void fit_targets(dm::PassState& pass) {
  for (unsigned n = dm::kMaxTargets; n-- > 0 && !targets_fit(pass);) {
    dm::TargetConfig& t = pass.target[n];
    if (!t.enable || t.format != dm::FMT_RGBA16F) continue;
    t.format = dm::FMT_RGBA8;
    t.pitch = align64(uint64_t(pass.width) * 4);
    t.clear_color &= 0xFFFFFFFFu;
  }
}

TestScene scene_random(Random& random, unsigned size, const RandomShape& shape) {
  TestScene t;
  t.scene.name = "random";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t max_w[] = {160, 400, 1024};
  const uint32_t max_h[] = {128, 300, 768};
  const unsigned max_draws[] = {3, 6, 8};
  const unsigned max_tris[] = {20, 60, 150};
  const unsigned passes = 1 + random.below(size == 0 ? 2 : 3);
  uint16_t draw_id = 1;
  for (unsigned n = 0; n < passes; n++) {
    // 4x surfaces stay within the 4 MB between a target and its samples
    const bool msaa4 = shape.msaa4 < 0 ? random.chance(0.25) : shape.msaa4 != 0;
    const uint32_t w = 16 + random.below(std::min(max_w[size], msaa4 ? 512u : 4096u) - 15);
    const uint32_t h = 16 + random.below(std::min(max_h[size], msaa4 ? 384u : 4096u) - 15);
    dm::PassState pass = rgba8_pass(random, n, w, h);
    pass.tile_size = shape.tile_size < 0 ? uint8_t(random.below(3)) : uint8_t(shape.tile_size);
    pass.tile_order = uint8_t(random.below(3));
    pass.msaa4 = msaa4;
    const unsigned targets = shape.targets ? shape.targets : random.chance(0.3) ? 2 : 1;
    for (unsigned k = 0; k < targets; k++) {
      random_target(random, pass, n, k);
      if (shape.load && k == 0) pass.target[k].load_op = dm::LOAD_LOAD;
    }
    fit_targets(pass);
    // Every z of the visible triangle lies below the cleared depth
    add_depth(pass, n, random.chance(0.7) ? 0xFFFFFF : 0x800000 + random.below(1u << 23));
    pass.depth.clear_stencil = uint8_t(random.below(4));
    if (random.chance(0.2) || shape.load) pass.depth.load_op = dm::LOAD_LOAD;
    if (random.chance(0.2)) pass.depth.store_op = dm::DEPTH_STORE_DISCARD;
    b.pass_begin(pass);

    const unsigned draws = 2 + random.below(max_draws[size]);
    for (unsigned d = 0; d < draws; d++) {
      dm::DrawState state = plain_state(w, h, draw_id++);
      for (unsigned k = 0; k < targets; k++) {
        random_blend(random, state, true, k);
        // The first draw blends, so the stored values depend on submission order
        if (d == 0 && !state.be.blend[k].enable) state.be.blend[k].enable = true;
      }
      if (random.chance(0.8)) state.be.depth_test = true;
      if (random.chance(0.2)) {
        state.be.stencil_enable = true;
        state.be.stencil_front = random_stencil_face(random);
        state.be.stencil_back =
            random.chance(0.5) ? state.be.stencil_front : random_stencil_face(random);
      }
      state.fe.cull_mode = uint8_t(random.chance(0.6) ? uint32_t(dm::CULL_NONE) : random.below(4));
      state.fe.front_face = uint8_t(random.below(2));
      state.be.may_discard = random.chance(0.2);
      if (d == 0) {
        state.be.depth_test = true;
        state.be.depth_write = true;
        state.be.depth_func =
            pass.depth.load_op == dm::LOAD_CLEAR ? dm::CMP_LESS : dm::CMP_ALWAYS;
        state.be.stencil_enable = false;
        state.fe.cull_mode = dm::CULL_NONE;
        state.be.may_discard = false;
      }
      b.draw_state(state);
      const uint8_t topology = uint8_t(random.below(3));
      const bool restart = random.chance(0.3);
      const uint32_t restart_index = random.chance(0.5) ? kRestart : 0xFFFFu;
      const unsigned triangles = 1 + random.below(max_tris[size]);
      const double extent = std::max(w, h) * (random.chance(0.3) ? 0.8 : 0.2);
      std::vector<dm::Vertex> vertices = random_topology(random, w, h, topology, triangles, extent,
                                                         0x10000 * d, restart, restart_index);
      if (random.chance(0.4)) {
        // Scaling a whole vertex keeps its screen position and depth but not its w, so the
        // barycentrics become perspective-correct. A vertex behind the eye sends its triangles
        // down the homogeneous path.
        for (dm::Vertex& v : vertices) {
          const float scale = float(0.25 + 3.0 * random.uniform());
          v.x *= scale;
          v.y *= scale;
          v.z *= scale;
          v.w *= scale;
          if (d != 0 && random.chance(0.03)) v.w = -v.w;
        }
      }
      if (d == 0) {
        // A list draw of its own first, then the random topology
        b.draw(dm::TOPO_TRI_LIST, visible_triangle(random, w, h, 0x10000 * draws));
      }
      b.draw(topology, vertices, restart, restart_index);
    }
    b.pass_end();
  }
  return t;
}

TestScene scene_handoff(Random& random, uint8_t tile_size) {
  TestScene t;
  t.scene.name = "handoff";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 128, h = 96;
  dm::PassState pass = rgba8_pass(random, 0, w, h);
  pass.tile_size = tile_size;
  pass.tile_order = uint8_t(random.below(3));
  pass.msaa4 = random.chance(0.3);
  const unsigned targets = 1 + random.below(tile_size == dm::TILE_32X32 ? 2 : 4);
  for (unsigned k = 0; k < targets; k++) {
    random_target(random, pass, 0, k);
    // Loads half the time, so a load into block 0 can also come too early
    if (random.chance(0.5)) pass.target[k].load_op = dm::LOAD_LOAD;
  }
  fit_targets(pass);
  add_depth(pass, 0);
  if (random.chance(0.5)) pass.depth.load_op = dm::LOAD_LOAD;
  b.pass_begin(pass);

  uint32_t tile_w = 32, tile_h = 32;
  tile_extent(tile_size, &tile_w, &tile_h);
  auto first_blocks = [&](uint32_t first_index) {
    std::vector<dm::Vertex> out;
    uint32_t index = first_index;
    for (uint32_t y = 0; y < h; y += tile_h) {
      for (uint32_t x = 0; x < w; x += tile_w) {
        const float z = float(0.1 + 0.8 * random.uniform());
        const dm::Vertex v0 = vertex_at(index++, x, y, w, h, z);
        const dm::Vertex v1 = vertex_at(index++, x + 8, y, w, h, z);
        const dm::Vertex v2 = vertex_at(index++, x, y + 8, w, h, z);
        const dm::Vertex v3 = vertex_at(index++, x + 8, y + 8, w, h, z);
        out.insert(out.end(), {v0, v1, v2, v2, v1, v3});
      }
    }
    return out;
  };
  // Depth is written but never tested, so that every draw reaches every block it covers
  auto blended = [&](uint16_t draw_id) {
    dm::DrawState state = plain_state(w, h, draw_id);
    for (unsigned k = 0; k < targets; k++) {
      random_blend(random, state, false, k);
      state.be.blend[k].enable = true;
    }
    state.be.depth_test = true;
    state.be.depth_write = true;
    state.be.depth_func = dm::CMP_ALWAYS;
    return state;
  };

  b.draw_state(blended(1));
  b.draw(dm::TOPO_TRI_LIST, first_blocks(0));
  b.draw_state(blended(2));
  b.draw(dm::TOPO_TRI_LIST, grid_mesh(random, w, h, 6, 4, 1000, -1.0f));
  b.draw_state(blended(3));
  b.draw(dm::TOPO_TRI_LIST, first_blocks(2000));
  t.options.meshes.push_back({2, w, h, 0, 0, w, h, pass.msaa4 ? 4u : 1u});
  b.pass_end();
  return t;
}

// Loaded tiles

// Full-area mesh and random blended triangles with depth tested, each pass's draws numbered from
// 10 * n + 1
static void loaded_draws(Random& random, dm::SceneBuilder& b,
                         const dm::PassState& pass, unsigned n, unsigned draws) {
  const uint32_t w = pass.width, h = pass.height;
  uint32_t index = 0;
  for (unsigned d = 0; d < draws; d++) {
    const uint16_t draw_id = uint16_t(10 * n + d + 1);
    dm::DrawState state = plain_state(w, h, draw_id);
    for (unsigned k = 0; k < dm::kMaxTargets; k++) {
      if (pass.target[k].enable) random_blend(random, state, true, k);
    }
    b.draw_state(state);
    if (d % 2 == 0) {
      b.draw(dm::TOPO_TRI_LIST, grid_mesh(random, w, h, 5, 3, index, -1.0f));
    } else {
      b.draw(dm::TOPO_TRI_LIST, random_triangles(random, w, h, 12, 60, index));
    }
    index += 1000;
  }
}

TestScene scene_load_job_boundary(Random& random) {
  TestScene t;
  t.scene.name = "load_job_boundary";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 128, h = 96;
  // The second pass renders to the first one's surfaces and loads them. It has a ring of the
  // usual size, so its job can be queued while the first pass's last job still stores.
  for (unsigned n = 0; n < 2; n++) {
    dm::PassState pass = rgba8_pass(random, 0, w, h);
    pass.ring_base = kRingBase + n * kRingStride;
    if (n == 0) pass.ring_size = min_ring_size(w, h) + 64 * 10;
    pass.partial_irq_en = true;
    pass.target[0].load_op = dm::LOAD_LOAD;
    add_depth(pass, 0);
    pass.depth.load_op = n == 0 ? dm::LOAD_CLEAR : dm::LOAD_LOAD;
    b.pass_begin(pass);
    loaded_draws(random, b, pass, n, 6);
    b.pass_end();
  }
  return t;
}

TestScene scene_load_sizes(Random& random) {
  TestScene t;
  t.scene.name = "load_sizes";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 128, h = 64;
  uint8_t sizes[] = {dm::TILE_32X32, dm::TILE_32X16, dm::TILE_16X16, dm::TILE_32X32};
  if (random.chance(0.5)) std::swap(sizes[1], sizes[2]);
  for (unsigned n = 0; n < 4; n++) {
    dm::PassState pass = rgba8_pass(random, n, w, h);
    pass.tile_size = sizes[n];
    pass.target[0].load_op = dm::LOAD_LOAD;
    if (sizes[n] != dm::TILE_32X32) {
      random_target(random, pass, n, 1);
      pass.target[1].load_op = dm::LOAD_LOAD;
      fit_targets(pass);
    }
    add_depth(pass, n);
    pass.depth.load_op = dm::LOAD_LOAD;
    b.pass_begin(pass);
    loaded_draws(random, b, pass, n, 2);
    b.pass_end();
  }
  return t;
}

// Loads and stores at job and pass boundaries

// A ring left at the size the scene gives it
static constexpr uint32_t kOpenRing = ~0u;
static constexpr uint32_t kRingSearchLines = 64;

using RingScene = std::function<TestScene(Random&, const std::vector<uint32_t>& extra_lines)>;
using JobPlan = std::function<bool(const dm::PassResult&)>;

// Builds the scene again with the ring of each planned pass one line larger, from the smallest
// legal ring, until the model renders that pass in its planned jobs
static TestScene fit_rings(Random& random, const RingScene& build,
                           const std::vector<JobPlan>& plans) {
  const Random start = random;
  std::vector<uint32_t> extra(plans.size(), kOpenRing);
  for (size_t n = 0; n < plans.size(); n++) {
    if (!plans[n]) continue;
    bool planned = false;
    for (uint32_t lines = 0; lines < kRingSearchLines && !planned; lines++) {
      extra[n] = lines;
      Random trial = start;
      const TestScene t = build(trial, extra);
      dm::Memory memory;
      dm::Model model(memory);
      model.keep_coverage = false;
      const dm::RunResult result = model.run(t.scene);
      planned = n < result.passes.size() && result.passes[n].valid && plans[n](result.passes[n]);
    }
    if (!planned) {
      Errors::report("the scene does not reach its case: no ring up to %u lines above the minimum "
                     "breaks pass %zu into its planned jobs",
                     kRingSearchLines, n);
      extra[n] = kOpenRing;
    }
  }
  random = start;
  return build(random, extra);
}

static void size_ring(dm::PassState& pass, uint32_t extra_lines) {
  if (extra_lines != kOpenRing) {
    pass.ring_size = min_ring_size(pass.width, pass.height) + 64 * extra_lines;
  }
}

static std::vector<bool> listed_bins(const dm::JobLists& job) {
  std::vector<bool> listed;
  for (const dm::BinList& bin : job.bins) listed.push_back(bin.header.entry_count != 0);
  return listed;
}

static bool lists_every_bin(const dm::JobLists& job) {
  for (const bool listed : listed_bins(job)) {
    if (!listed) return false;
  }
  return true;
}

// Blended and depth-tested rectangle of two triangles, sloped in depth, a quarter pixel inside
// its bounds so that it lists no bin beyond them
static void blended_rect(Random& random, dm::SceneBuilder& b, const dm::PassState& pass,
                         uint16_t draw_id, uint32_t x0, uint32_t y0, uint32_t x1, uint32_t y1) {
  const uint32_t w = pass.width, h = pass.height;
  dm::DrawState state = plain_state(w, h, draw_id);
  for (unsigned k = 0; k < dm::kMaxTargets; k++) {
    if (pass.target[k].enable) random_blend(random, state, pass.depth.enable, k);
  }
  b.draw_state(state);
  const uint32_t index = 4u * draw_id;
  auto corner = [&](uint32_t n, double x, double y) {
    return vertex_at(index + n, x, y, w, h, float(0.1 + 0.8 * random.uniform()));
  };
  const double left = x0 + 0.25, top = y0 + 0.25, right = x1 - 0.25, bottom = y1 - 0.25;
  const dm::Vertex v0 = corner(0, left, top), v1 = corner(1, right, top);
  const dm::Vertex v2 = corner(2, left, bottom), v3 = corner(3, right, bottom);
  b.draw(dm::TOPO_TRI_LIST, {v0, v1, v2, v2, v1, v3});
}

static constexpr unsigned kResumeSmallDraws = 9;

TestScene scene_resume_small(Random& random) {
  auto build = [](Random& r, const std::vector<uint32_t>& extra) {
    TestScene t;
    t.scene.name = "resume_small";
    t.scene.memory = dm::Memory(r.next() | 1);
    dm::SceneBuilder b(t.scene);
    for (unsigned n = 0; n < 2; n++) {
      const uint32_t w = 32 * (n + 1), h = 32;
      dm::PassState pass = rgba8_pass(r, n, w, h);
      add_depth(pass, n);
      pass.partial_irq_en = true;
      size_ring(pass, extra[n]);
      b.pass_begin(pass);
      for (unsigned d = 0; d < kResumeSmallDraws; d++) {
        blended_rect(r, b, pass, uint16_t(16 * n + d + 1), 0, 0, w, h);
      }
      b.pass_end();
    }
    return t;
  };
  auto three_whole_jobs = [](const dm::PassResult& pass) {
    if (pass.jobs.size() != 3) return false;
    for (const dm::JobLists& job : pass.jobs) {
      if (!lists_every_bin(job)) return false;
    }
    return true;
  };
  return fit_rings(random, build, {three_whole_jobs, three_whole_jobs});
}

TestScene scene_resume_untouched(Random& random) {
  auto build = [](Random& r, const std::vector<uint32_t>& extra) {
    TestScene t;
    t.scene.name = "resume_untouched";
    t.scene.memory = dm::Memory(r.next() | 1);
    dm::SceneBuilder b(t.scene);
    const uint32_t w = 128, h = 64;
    dm::PassState first = rgba8_pass(r, 0, w, h);
    first.tile_order = dm::ORDER_SERPENTINE;
    add_depth(first, 0);
    first.partial_irq_en = true;
    size_ring(first, extra[0]);
    b.pass_begin(first);

    // Left two bin columns, then the right three, then everything
    uint16_t id = 1;
    for (unsigned d = 0; d < 4; d++) blended_rect(r, b, first, id++, 0, 0, 64, h);
    for (unsigned d = 0; d < 3; d++) blended_rect(r, b, first, id++, 32, 0, w, h);
    for (unsigned d = 0; d < 2; d++) blended_rect(r, b, first, id++, 0, 0, w, h);
    b.pass_end();

    // Bin (0,1), stored last in the serpentine order, comes third in the Morton order
    dm::PassState second = rgba8_pass(r, 0, w, h);
    second.ring_base = kRingBase + kRingStride;
    second.tile_size = dm::TILE_32X16;
    second.tile_order = dm::ORDER_MORTON;
    add_depth(second, 0);
    b.pass_begin(second);
    blended_rect(r, b, second, 17, 96, 0, 128, 32);
    b.pass_end();
    return t;
  };
  auto untouched_in_second_job = [](const dm::PassResult& pass) {
    if (pass.jobs.size() != 3 || !lists_every_bin(pass.jobs[2])) return false;
    const std::vector<bool> before = listed_bins(pass.jobs[0]);
    const std::vector<bool> after = listed_bins(pass.jobs[1]);
    bool touched = false, untouched = false;
    for (size_t n = 0; n < after.size(); n++) {
      if (after[n] && before[n]) touched = true;
      if (after[n] && !before[n]) untouched = true;
    }
    return touched && untouched;
  };
  return fit_rings(random, build, {untouched_in_second_job, nullptr});
}

TestScene scene_pass_sizes(Random& random) {
  TestScene t;
  t.scene.name = "pass_sizes";
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  const uint32_t w = 128, h = 64;
  dm::PassState first = rgba8_pass(random, 0, w, h);
  first.tile_order = dm::ORDER_SERPENTINE;
  add_depth(first, 0);
  b.pass_begin(first);
  uint16_t id = 1;
  for (unsigned d = 0; d < 2; d++) blended_rect(random, b, first, id++, 0, 0, w, h);
  // Bins (1,1) and (0,1) come last in the serpentine order
  for (unsigned d = 0; d < 6; d++) blended_rect(random, b, first, id++, 0, 32, 64, h);
  b.pass_end();

  dm::PassState second = rgba8_pass(random, 0, w, h);
  second.ring_base = kRingBase + kRingStride;
  second.tile_size = dm::TILE_16X16;
  second.target[0].load_op = dm::LOAD_LOAD;
  add_depth(second, 0);
  second.depth.load_op = dm::LOAD_LOAD;
  b.pass_begin(second);
  for (unsigned d = 0; d < 2; d++) blended_rect(random, b, second, id++, 0, 32, 48, h);
  b.pass_end();
  return t;
}

TestScene scene_resume_msaa(Random& random, uint8_t format) {
  auto build = [format](Random& r, const std::vector<uint32_t>& extra) {
    TestScene t;
    t.scene.name = "resume_msaa";
    t.scene.memory = dm::Memory(r.next() | 1);
    dm::SceneBuilder b(t.scene);
    const uint32_t w = 128, h = 64;
    dm::PassState pass = rgba8_pass(r, 0, w, h);
    pass.msaa4 = true;
    dm::TargetConfig& target = pass.target[0];
    target.ms_base = target.base + 0x01000000ull;
    if (format == dm::FMT_RGBA16F) {
      target.format = format;
      target.pitch = align64(uint64_t(w) * dm::format_bytes(format));
      target.clear_color = r.next();
    }
    add_depth(pass, 0);
    pass.depth.store_op = dm::DEPTH_STORE_DISCARD;
    pass.partial_irq_en = true;
    size_ring(pass, extra[0]);
    b.pass_begin(pass);
    uint16_t id = 1;
    for (unsigned d = 0; d < 3; d++) blended_rect(r, b, pass, id++, 0, 0, w, h);
    for (unsigned d = 0; d < 2; d++) blended_rect(r, b, pass, id++, 0, 0, 32, h);
    b.pass_end();

    // Single-sample 16x16 tiles loading the resolved target that the streamed tiles wrote last
    dm::PassState next = rgba8_pass(r, 1, w, h);
    next.tile_size = dm::TILE_16X16;
    next.target[0].format = target.format;
    next.target[0].base = target.base;
    next.target[0].pitch = target.pitch;
    next.target[0].load_op = dm::LOAD_LOAD;
    add_depth(next, 1);
    b.pass_begin(next);
    blended_rect(r, b, next, id++, 32, 0, w, h);
    b.pass_end();
    return t;
  };
  // The second job draws into the first bin column alone
  auto second_job_in_first_column = [](const dm::PassResult& pass) {
    if (pass.jobs.size() != 2 || !lists_every_bin(pass.jobs[0])) return false;
    for (const dm::BinList& bin : pass.jobs[1].bins) {
      if ((bin.header.entry_count != 0) != (bin.bx == 0)) return false;
    }
    return true;
  };
  return fit_rings(random, build, {second_job_in_first_column, nullptr});
}

TestScene scene_resume_small_tiles(Random& random) {
  auto build = [](Random& r, const std::vector<uint32_t>& extra) {
    TestScene t;
    t.scene.name = "resume_small_tiles";
    t.scene.memory = dm::Memory(r.next() | 1);
    dm::SceneBuilder b(t.scene);
    // One pixel row, so that every tile stores a single line
    const uint32_t w = 512, h = 1;
    dm::PassState pass = rgba8_pass(r, 0, w, h);
    pass.tile_size = dm::TILE_16X16;
    pass.partial_irq_en = true;
    size_ring(pass, extra[0]);
    b.pass_begin(pass);
    for (uint16_t d = 0; d < 6; d++) blended_rect(r, b, pass, uint16_t(d + 1), 0, 0, w, h);
    b.pass_end();
    return t;
  };
  auto three_whole_jobs = [](const dm::PassResult& pass) {
    if (pass.jobs.size() != 3) return false;
    for (const dm::JobLists& job : pass.jobs) {
      if (!lists_every_bin(job)) return false;
    }
    return true;
  };
  return fit_rings(random, build, {three_whole_jobs});
}

}  // namespace tb
