// Top-level tests of tile-slot layouts
#include "tb_slots.h"

#include <algorithm>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

namespace tb {

namespace {

// A layer is one 32-bit colour word a sample: one for RGBA8 and RGB10A2, two for RGBA16F
unsigned pass_layers(const dm::PassState& pass) {
  unsigned layers = 0;
  for (const dm::TargetConfig& t : pass.target) layers += t.enable ? dm::format_bytes(t.format) / 4 : 0;
  return layers;
}

// Slots a buffer under the slot layout: one at 32x32, two at 32x16 and four at 16x16, half as
// many when a 4x pass has more than four layers
unsigned slots_per_buffer(const dm::PassState& pass) {
  const unsigned base = pass.tile_size == dm::TILE_32X32 ? 1 : pass.tile_size == dm::TILE_32X16 ? 2 : 4;
  return pass.msaa4 && pass_layers(pass) > 4 ? std::max(1u, base / 2) : base;
}

std::string describe(const dm::PassState& pass) {
  uint32_t tile_w = 32, tile_h = 32;
  tile_extent(pass.tile_size, &tile_w, &tile_h);
  std::string formats;
  for (const dm::TargetConfig& t : pass.target) {
    if (t.enable) formats += strprintf("%s%u", formats.empty() ? "" : ",", t.format);
  }
  return strprintf("%ux%u %ux%u tiles %s, %u layers (formats %s), %u slots a buffer", pass.width,
                   pass.height, tile_w, tile_h, pass.msaa4 ? "4x" : "1x", pass_layers(pass),
                   formats.c_str(), slots_per_buffer(pass));
}

uint32_t aligned_pitch(uint32_t width, uint8_t format) {
  return (width * dm::format_bytes(format) + 63) / 64 * 64;
}

// Colour targets of pass n that add up to the given layers, in random formats and order, with
// as many RGBA16F targets as the layers allow when widest is set
void set_layers(Random& random, dm::PassState& pass, unsigned n, unsigned layers,
                bool widest = false) {
  std::vector<unsigned> wide_counts;
  for (unsigned wide = 0; 2 * wide <= layers; wide++) {
    const unsigned targets = layers - wide;
    if (targets >= 1 && targets <= dm::kMaxTargets) wide_counts.push_back(wide);
  }
  const unsigned wide =
      widest ? wide_counts.back() : wide_counts[random.below(unsigned(wide_counts.size()))];
  std::vector<uint8_t> formats(wide, dm::FMT_RGBA16F);
  while (formats.size() < layers - wide) {
    formats.push_back(random.chance(0.5) ? dm::FMT_RGBA8 : dm::FMT_RGB10A2);
  }
  for (size_t k = formats.size(); k > 1; k--) std::swap(formats[k - 1], formats[random.below(unsigned(k))]);
  for (unsigned k = 0; k < dm::kMaxTargets; k++) {
    dm::TargetConfig& t = pass.target[k];
    if (k >= formats.size()) {
      t.enable = false;
      continue;
    }
    random_target(random, pass, n, k);
    t.format = formats[k];
    t.pitch = aligned_pitch(pass.width, t.format);
    if (t.format != dm::FMT_RGBA16F) t.clear_color &= 0xFFFFFFFFu;
  }
}

// Every attachment loads, clears or does not care at random, with at least one load and one
// clear among them
void mix_loads(Random& random, dm::PassState& pass) {
  std::vector<uint8_t*> ops;
  for (dm::TargetConfig& t : pass.target) {
    if (t.enable) ops.push_back(&t.load_op);
  }
  if (pass.depth.enable) ops.push_back(&pass.depth.load_op);
  for (uint8_t* op : ops) *op = uint8_t(random.below(3));
  if (ops.size() < 2) return;
  const unsigned load = random.below(unsigned(ops.size()));
  const unsigned clear = (load + 1 + random.below(unsigned(ops.size()) - 1)) % unsigned(ops.size());
  *ops[load] = dm::LOAD_LOAD;
  *ops[clear] = dm::LOAD_CLEAR;
}

// Full-area mesh first, then blended random triangles and meshes in turn, draws numbered from
// 16 * n + 1
void full_draws(Random& random, dm::SceneBuilder& b, const dm::PassState& pass, unsigned n,
                unsigned draws) {
  const uint32_t w = pass.width, h = pass.height;
  for (unsigned d = 0; d < draws; d++) {
    dm::DrawState state = plain_state(w, h, uint16_t(16 * n + d + 1));
    for (unsigned k = 0; k < dm::kMaxTargets; k++) {
      if (pass.target[k].enable) random_blend(random, state, pass.depth.enable, k);
    }
    if (d == 0) state.be.depth_test = false;
    b.draw_state(state);
    if (d % 2 == 0) {
      b.draw(dm::TOPO_TRI_LIST, grid_mesh(random, w, h, 5, 3, 1000 * d, -1.0f));
    } else {
      b.draw(dm::TOPO_TRI_LIST, random_triangles(random, w, h, 10, 40, 1000 * d));
    }
  }
}

// A triangle of a few pixels near (x, y)
std::vector<dm::Vertex> small_triangle(Random& random, uint32_t index, double x, double y,
                                       const dm::PassState& pass) {
  const float z = float(0.1 + 0.8 * random.uniform());
  const double size = 2.0 + 4.0 * random.uniform();
  return {vertex_at(index, x, y, pass.width, pass.height, z),
          vertex_at(index + 1, x + size, y, pass.width, pass.height, z),
          vertex_at(index + 2, x, y + size, pass.width, pass.height, z)};
}

// Opaque draw state that writes depth everywhere it draws
dm::DrawState opaque_state(const dm::PassState& pass, uint16_t draw_id) {
  dm::DrawState state = plain_state(pass.width, pass.height, draw_id);
  state.be.depth_test = pass.depth.enable;
  state.be.depth_write = pass.depth.enable;
  state.be.depth_func = dm::CMP_ALWAYS;
  return state;
}

// Covered samples per tile of pass n in the model, keyed ty << 16 | tx
std::map<uint32_t, uint64_t> covered_samples(const SceneRun& run, unsigned n) {
  const dm::PassState& pass = run.expected().passes[n].state;
  uint32_t tile_w = 32, tile_h = 32;
  tile_extent(pass.tile_size, &tile_w, &tile_h);
  std::map<uint32_t, uint64_t> covered;
  for (const dm::TriangleResult& triangle : run.expected().triangles) {
    if (triangle.id.pass != n) continue;
    for (const dm::BlockCoverage& block : triangle.raster) {
      const uint32_t key = ((8u * block.block_y / tile_h) << 16) | (8u * block.block_x / tile_w);
      for (const uint16_t quad : block.quad) covered[key] += unsigned(__builtin_popcount(quad));
    }
  }
  return covered;
}

uint64_t tile_samples(const dm::PassState& pass) {
  uint32_t tile_w = 32, tile_h = 32;
  tile_extent(pass.tile_size, &tile_w, &tile_h);
  return uint64_t(tile_w) * tile_h * (pass.msaa4 ? 4 : 1);
}

// Tiles of pass n that the model renders (their bin lists primitives in the last job), keyed
// ty << 16 | tx
std::set<uint32_t> rendered_tiles(const SceneRun& run, unsigned n) {
  const dm::PassResult& result = run.expected().passes[n];
  std::set<uint32_t> tiles;
  if (result.jobs.empty()) return tiles;
  uint32_t tile_w = 32, tile_h = 32;
  tile_extent(result.state.tile_size, &tile_w, &tile_h);
  for (const dm::BinList& bin : result.jobs.back().bins) {
    if (bin.header.entry_count == 0) continue;
    for (uint32_t y = 32 * bin.by; y < 32 * bin.by + 32 && y < result.state.height; y += tile_h) {
      for (uint32_t x = 32 * bin.bx; x < 32 * bin.bx + 32 && x < result.state.width; x += tile_w) {
        tiles.insert(((y / tile_h) << 16) | (x / tile_w));
      }
    }
  }
  return tiles;
}

// Tiles of pass n at the ports, in the order of their first group
std::vector<const ResolveTraffic::Tile*> pass_tiles(const ResolveTraffic& traffic, unsigned n) {
  std::vector<const ResolveTraffic::Tile*> tiles;
  for (const ResolveTraffic::Tile* tile : traffic.tiles_by_first_group()) {
    if ((tile->key >> 40) == n) tiles.push_back(tile);
  }
  return tiles;
}

bool same_layout(const dm::PassState& a, const dm::PassState& b) {
  if (a.tile_size != b.tile_size || a.msaa4 != b.msaa4) return false;
  for (unsigned k = 0; k < dm::kMaxTargets; k++) {
    if (a.target[k].enable != b.target[k].enable) return false;
    if (a.target[k].enable && a.target[k].format != b.target[k].format) return false;
  }
  return true;
}

bool check_pass(const SceneRun& run, unsigned n, uint8_t tile_size, bool msaa4, unsigned layers) {
  if (n >= run.expected().passes.size() || !run.expected().passes[n].valid) {
    Errors::report("the scene does not reach its case: the model has no valid pass %u", n);
    return false;
  }
  const dm::PassState& pass = run.expected().passes[n].state;
  if (pass.tile_size != tile_size || pass.msaa4 != msaa4 || pass_layers(pass) != layers) {
    Errors::report("the scene does not reach its case: pass %u is %s, planned tile size %u %s "
                   "with %u layers",
                   n, describe(pass).c_str(), tile_size, msaa4 ? "4x" : "1x", layers);
    return false;
  }
  return true;
}

}  // namespace

// 32x16 and 16x16 passes of one to eight layers at 1x and 4x, with colour and depth loaded and
// cleared at random, every tile drawn
void test_slot_layers(Context& c) {
  Random random(c.random.next());
  Env env(c.argc, c.argv, c.config);
  std::set<unsigned> slots_reached;
  std::set<std::string> cases;
  for (const uint8_t size : {dm::TILE_32X16, dm::TILE_16X16}) {
    for (const bool msaa4 : {false, true}) {
      env.reset(8, true);
      TestScene t;
      t.scene.name = "slot layers";
      t.scene.memory = dm::Memory(random.next() | 1);
      dm::SceneBuilder b(t.scene);
      std::vector<unsigned> order = {1, 2, 3, 4, 5, 6, 7, 8};
      for (size_t k = order.size(); k > 1; k--) std::swap(order[k - 1], order[random.below(unsigned(k))]);
      const uint32_t w = 96, h = 64;
      for (unsigned n = 0; n < order.size(); n++) {
        dm::PassState pass = rgba8_pass(random, n, w, h);
        pass.tile_size = size;
        pass.tile_order = uint8_t(random.below(3));
        pass.msaa4 = msaa4;
        set_layers(random, pass, n, order[n]);
        add_depth(pass, n);
        mix_loads(random, pass);
        b.pass_begin(pass);
        full_draws(random, b, pass, n, 3);
        b.pass_end();
      }
      SceneRun run(env, t.scene, t.options);
      ResolveTraffic traffic(env);
      run_recorded(run, traffic);

      uint32_t tile_w = 32, tile_h = 32;
      tile_extent(size, &tile_w, &tile_h);
      const size_t tiles = size_t(w / tile_w) * (h / tile_h);
      for (unsigned n = 0; n < order.size(); n++) {
        if (!check_pass(run, n, size, msaa4, order[n])) continue;
        const dm::PassState& pass = run.expected().passes[n].state;
        const auto seen = pass_tiles(traffic, n);
        size_t loaded = 0;
        for (const ResolveTraffic::Tile* tile : seen) loaded += tile->loads.empty() ? 0 : 1;
        Errors::note("pass %u: %s, %zu of %zu tiles with groups, %zu of them loaded", n,
                     describe(pass).c_str(), seen.size(), tiles, loaded);
        if (seen.size() != tiles || loaded != tiles) {
          Errors::report("the scene does not reach its case: pass %u has groups in %zu and loads "
                         "in %zu of its %zu tiles",
                         n, seen.size(), loaded, tiles);
          continue;
        }
        slots_reached.insert(slots_per_buffer(pass));
        cases.insert(strprintf("%u %u %u", size, msaa4 ? 1 : 0, order[n]));
      }
      if (Errors::count()) return;
    }
  }
  if (cases.size() != 32 || slots_reached != std::set<unsigned>{1, 2, 4}) {
    Errors::report("the scene does not reach its case: %zu of 32 tile size, sample count and "
                   "layer cases, %zu of the three slot counts",
                   cases.size(), slots_reached.size());
  }
}

// Back-to-back 16x16 passes of one slot layout whose colour and depth clear values alternate,
// over sparse tiles: a few small triangles, so that most rendered tiles store their clear
// values, and empty bins between them
void test_slot_clears(Context& c) {
  Random random(c.random.next());
  Env env(c.argc, c.argv, c.config);
  for (unsigned round = 0; round < 2; round++) {
    const bool msaa4 = round == 1;
    env.reset(8, true);
    // The second round holds the write path back, so that old tiles are read out late
    env.axi.config().write_stall_period = round == 1 ? 3000 : 0;
    env.axi.config().write_stall = round == 1 ? 1000 + random.below(800) : 0;
    TestScene t;
    t.scene.name = "slot clears";
    t.scene.memory = dm::Memory(random.next() | 1);
    dm::SceneBuilder b(t.scene);
    const uint32_t w = 128, h = 64;
    const unsigned passes = 6;
    std::vector<uint8_t> formats = {dm::FMT_RGBA8};
    if (msaa4) formats = {dm::FMT_RGBA16F, random.chance(0.5) ? dm::FMT_RGBA8 : dm::FMT_RGB10A2};
    uint64_t previous_colour = 0;
    for (unsigned n = 0; n < passes; n++) {
      dm::PassState pass = rgba8_pass(random, n, w, h);
      pass.tile_size = dm::TILE_16X16;
      pass.msaa4 = msaa4;
      for (unsigned k = 0; k < formats.size(); k++) {
        dm::TargetConfig& target = pass.target[k];
        random_target(random, pass, n, k);
        target.format = formats[k];
        target.pitch = aligned_pitch(w, target.format);
        target.load_op = dm::LOAD_CLEAR;
        target.store_op = msaa4 ? dm::STORE_BOTH : dm::STORE_RESOLVE;
        if (target.format != dm::FMT_RGBA16F) target.clear_color &= 0xFFFFFFFFu;
      }
      if (pass.target[0].clear_color == previous_colour) pass.target[0].clear_color ^= 0x00FF00FFu;
      previous_colour = pass.target[0].clear_color;
      add_depth(pass, n, n % 2 == 0 ? 0xFFFFFF : 0x000000);
      pass.depth.clear_stencil = uint8_t(n % 2 == 0 ? 0x00 : 0xA5);
      b.pass_begin(pass);
      b.draw_state(opaque_state(pass, uint16_t(16 * n + 1)));
      // One small triangle in one tile of three to five of the eight bins
      std::vector<uint32_t> bins;
      for (uint32_t bin = 0; bin < (w / 32) * (h / 32); bin++) bins.push_back(bin);
      for (size_t k = bins.size(); k > 1; k--) std::swap(bins[k - 1], bins[random.below(unsigned(k))]);
      bins.resize(3 + random.below(3));
      std::vector<dm::Vertex> vertices;
      for (const uint32_t bin : bins) {
        const double x = 32.0 * (bin % (w / 32)) + 16 * random.below(2) + 2 + 6 * random.uniform();
        const double y = 32.0 * (bin / (w / 32)) + 16 * random.below(2) + 2 + 6 * random.uniform();
        const auto triangle = small_triangle(random, uint32_t(vertices.size()), x, y, pass);
        vertices.insert(vertices.end(), triangle.begin(), triangle.end());
      }
      b.draw(dm::TOPO_TRI_LIST, vertices);
      b.pass_end();
    }
    SceneRun run(env, t.scene, t.options);
    ResolveTraffic traffic(env);
    run_recorded(run, traffic);
    env.axi.config().write_stall_period = 0;
    env.axi.config().write_stall = 0;

    for (unsigned n = 0; n < passes; n++) {
      if (!check_pass(run, n, dm::TILE_16X16, msaa4, msaa4 ? 3 : 1)) continue;
      const dm::PassState& pass = run.expected().passes[n].state;
      const std::set<uint32_t> rendered = rendered_tiles(run, n);
      const auto covered = covered_samples(run, n);
      std::set<uint32_t> with_groups;
      for (const ResolveTraffic::Tile* tile : pass_tiles(traffic, n)) {
        with_groups.insert(uint32_t(tile->key & 0xFFFFFFFFu));
      }
      unsigned blank = 0, sparse = 0;
      for (const uint32_t tile : rendered) {
        const auto found = covered.find(tile);
        const uint64_t samples = found == covered.end() ? 0 : found->second;
        if (samples == 0 && !with_groups.count(tile)) blank++;
        if (samples > 0 && samples * 8 < tile_samples(pass)) sparse++;
      }
      const size_t all_tiles = size_t(w / 16) * (h / 16);
      Errors::note("pass %u: %s, colour cleared to 0x%llx, depth to 0x%06x: %zu of %zu tiles "
                   "rendered, %u of them without a group, %u with an eighth or less covered",
                   n, describe(pass).c_str(), (unsigned long long)pass.target[0].clear_color,
                   pass.depth.clear_depth, rendered.size(), all_tiles, blank, sparse);
      bool reached = rendered.size() >= 8 && rendered.size() < all_tiles && blank >= 4 && sparse >= 2;
      if (n > 0) {
        const dm::PassState& before = run.expected().passes[n - 1].state;
        reached = reached && same_layout(before, pass) &&
                  before.target[0].clear_color != pass.target[0].clear_color &&
                  before.depth.clear_depth != pass.depth.clear_depth;
      }
      if (!reached) {
        Errors::report("the scene does not reach its case: pass %u is not a sparse pass of the "
                       "layout before it with other clear values",
                       n);
      }
    }
    if (Errors::count()) return;
  }
}

// Slot layout changes in both directions, each pass ending in sparse tiles: a full-width
// rectangle over the upper part, and one small triangle in each tile of the last bin row
void test_slot_layouts(Context& c) {
  struct Plan {
    uint8_t tile_size;
    bool msaa4;
    unsigned layers;
  };
  const Plan plans[] = {
      {dm::TILE_16X16, false, 1}, {dm::TILE_16X16, true, 6},  {dm::TILE_16X16, false, 1},
      {dm::TILE_16X16, true, 8},  {dm::TILE_32X32, false, 1}, {dm::TILE_16X16, false, 1},
      {dm::TILE_32X32, true, 2},  {dm::TILE_16X16, true, 2},
  };
  const unsigned passes = sizeof(plans) / sizeof(plans[0]);
  Random random(c.random.next());
  Env env(c.argc, c.argv, c.config);
  for (unsigned round = 0; round < 2; round++) {
    env.reset(8, true);
    env.axi.config().write_stall_period = round == 1 ? 3000 : 0;
    env.axi.config().write_stall = round == 1 ? 1000 + random.below(800) : 0;
    TestScene t;
    t.scene.name = "slot layouts";
    t.scene.memory = dm::Memory(random.next() | 1);
    dm::SceneBuilder b(t.scene);
    const uint32_t w = 96, h = 96;
    for (unsigned n = 0; n < passes; n++) {
      dm::PassState pass = rgba8_pass(random, n, w, h);
      pass.tile_size = plans[n].tile_size;
      pass.msaa4 = plans[n].msaa4;
      set_layers(random, pass, n, plans[n].layers, plans[n].layers > 4);
      for (dm::TargetConfig& target : pass.target) {
        target.load_op = random.chance(0.8) ? dm::LOAD_CLEAR : dm::LOAD_LOAD;
      }
      add_depth(pass, n, random.chance(0.5) ? 0xFFFFFF : random.below(1u << 24));
      b.pass_begin(pass);

      dm::DrawState state = opaque_state(pass, uint16_t(16 * n + 1));
      for (unsigned k = 0; k < dm::kMaxTargets; k++) {
        if (pass.target[k].enable && random.chance(0.5)) random_blend(random, state, false, k);
      }
      b.draw_state(state);
      const double bottom = h - 32 - 0.25;
      const float z = float(0.2 + 0.6 * random.uniform());
      const dm::Vertex v0 = vertex_at(0, 0.25, 0.25, w, h, z), v1 = vertex_at(1, w - 0.25, 0.25, w, h, z);
      const dm::Vertex v2 = vertex_at(2, 0.25, bottom, w, h, z), v3 = vertex_at(3, w - 0.25, bottom, w, h, z);
      std::vector<dm::Vertex> vertices = {v0, v1, v2, v2, v1, v3};
      uint32_t tile_w = 32, tile_h = 32;
      tile_extent(pass.tile_size, &tile_w, &tile_h);
      for (uint32_t y = h - 32; y < h; y += tile_h) {
        for (uint32_t x = 0; x < w; x += tile_w) {
          const auto triangle = small_triangle(random, uint32_t(vertices.size()),
                                               x + 2 + 6 * random.uniform(),
                                               y + 2 + 6 * random.uniform(), pass);
          vertices.insert(vertices.end(), triangle.begin(), triangle.end());
        }
      }
      b.draw(dm::TOPO_TRI_LIST, vertices);
      b.pass_end();
    }
    SceneRun run(env, t.scene, t.options);
    ResolveTraffic traffic(env);
    run_recorded(run, traffic);
    const unsigned stall = env.axi.config().write_stall;
    env.axi.config().write_stall_period = 0;
    env.axi.config().write_stall = 0;

    unsigned to_fewer = 0, to_more = 0, size_changes = 0;
    std::string gaps;
    for (unsigned n = 0; n < passes; n++) {
      if (!check_pass(run, n, plans[n].tile_size, plans[n].msaa4, plans[n].layers)) continue;
      const dm::PassState& pass = run.expected().passes[n].state;
      const auto seen = pass_tiles(traffic, n);
      const auto covered = covered_samples(run, n);
      // The last tiles at the port, one per slot of the pass, must be the sparse ones
      const size_t last = std::min<size_t>(seen.size(), 2 * slots_per_buffer(pass));
      unsigned sparse = 0;
      for (size_t k = seen.size() - last; k < seen.size(); k++) {
        const auto found = covered.find(uint32_t(seen[k]->key & 0xFFFFFFFFu));
        if (found != covered.end() && found->second * 8 < tile_samples(pass)) sparse++;
      }
      Errors::note("pass %u: %s, %zu tiles with groups, the last %zu of them %u sparse", n,
                   describe(pass).c_str(), seen.size(), last, sparse);
      if (seen.empty() || sparse != last) {
        Errors::report("the scene does not reach its case: pass %u does not end in sparse "
                       "tiles at the group port",
                       n);
        continue;
      }
      if (n == 0) continue;
      const dm::PassState& before = run.expected().passes[n - 1].state;
      const auto previous = pass_tiles(traffic, n - 1);
      if (previous.empty()) continue;
      uint64_t previous_last = 0;
      for (const ResolveTraffic::Tile* tile : previous) previous_last = std::max(previous_last, tile->group_last);
      const unsigned from = slots_per_buffer(before), to = slots_per_buffer(pass);
      if (to < from) to_fewer++;
      if (to > from) to_more++;
      if (before.tile_size != pass.tile_size) size_changes++;
      gaps += strprintf("\n  pass %u to %u, %u to %u slots a buffer, tile size %u to %u, %u to %u "
                        "layers: %lld cycles from the last group to the next pass's first",
                        n - 1, n, from, to, before.tile_size, pass.tile_size, pass_layers(before),
                        pass_layers(pass), (long long)seen.front()->group_first - (long long)previous_last);
    }
    Errors::note("perf: gaps at the slot layout changes, write path stalled %u of every 3000 "
                 "cycles:%s",
                 stall, gaps.c_str());
    if (to_fewer < 2 || to_more < 2 || size_changes < 2) {
      Errors::report("the scene does not reach its case: %u changes to fewer slots, %u to more, "
                     "%u of tile size",
                     to_fewer, to_more, size_changes);
    }
    if (Errors::count()) return;
  }
}

// Resumed partial renders on 16x16 tiles that load and store colour and depth, at 1x with one
// layer and at 4x with two
void test_slot_resume(Context& c) {
  Random random(c.random.next());
  const uint32_t w = 128, h = 64;
  auto build = [&](Random& r, const uint32_t extra[2]) {
    TestScene t;
    t.scene.name = "slot resume";
    t.scene.memory = dm::Memory(r.next() | 1);
    dm::SceneBuilder b(t.scene);
    for (unsigned n = 0; n < 2; n++) {
      dm::PassState pass = rgba8_pass(r, n, w, h);
      pass.tile_size = dm::TILE_16X16;
      pass.msaa4 = n == 1;
      pass.partial_irq_en = true;
      set_layers(r, pass, n, n == 0 ? 1 : 2);
      for (dm::TargetConfig& target : pass.target) target.load_op = dm::LOAD_LOAD;
      add_depth(pass, n);
      pass.depth.load_op = dm::LOAD_LOAD;
      if (extra[n] != ~0u) pass.ring_size = min_ring_size(w, h) + 64 * extra[n];
      b.pass_begin(pass);
      full_draws(r, b, pass, n, 8);
      b.pass_end();
    }
    return t;
  };

  // Each pass's ring is the smallest that renders it in two or three jobs
  const Random start = random;
  uint32_t extra[2] = {~0u, ~0u};
  for (unsigned n = 0; n < 2; n++) {
    bool planned = false;
    for (uint32_t lines = 0; lines < 64 && !planned; lines++) {
      extra[n] = lines;
      Random trial = start;
      const TestScene t = build(trial, extra);
      dm::Memory memory;
      dm::Model model(memory);
      model.keep_coverage = false;
      const dm::RunResult result = model.run(t.scene);
      planned = result.passes.size() == 2 && result.passes[n].valid &&
                result.passes[n].partial_renders >= 1 && result.passes[n].partial_renders <= 2;
    }
    if (!planned) Errors::report("the scene does not reach its case: no ring breaks pass %u", n);
  }
  random = start;
  TestScene t = build(random, extra);

  Env env(c.argc, c.argv, c.config);
  env.reset(8, true);
  SceneRun run(env, t.scene, t.options);
  ResolveTraffic traffic(env);
  run_recorded(run, traffic);

  // Lines loaded after the same line was stored and acknowledged, by pass
  std::map<uint64_t, uint64_t> acknowledged;
  for (const ResolveTraffic::Line& line : traffic.stores()) {
    if (line.done == kNever) continue;
    const auto found = acknowledged.emplace(line.addr, line.done).first;
    found->second = std::min(found->second, line.done);
  }
  uint64_t reloaded[2] = {0, 0};
  for (const ResolveTraffic::Line& line : traffic.loads()) {
    const auto found = acknowledged.find(line.addr);
    if (line.tile == kNever || found == acknowledged.end() || found->second > line.issued) continue;
    if ((line.tile >> 40) < 2) reloaded[line.tile >> 40]++;
  }
  const unsigned layers[2] = {1, 2};
  for (unsigned n = 0; n < 2; n++) {
    if (!check_pass(run, n, dm::TILE_16X16, n == 1, layers[n])) continue;
    const dm::PassResult& pass = run.expected().passes[n];
    Errors::note("pass %u: %s, ring %u bytes, %u partial renders, %llu lines loaded after their "
                 "store was acknowledged",
                 n, describe(pass.state).c_str(), pass.state.ring_size, pass.partial_renders,
                 (unsigned long long)reloaded[n]);
    if (pass.partial_renders == 0 || reloaded[n] == 0) {
      Errors::report("the scene does not reach its case: pass %u has %u partial renders and "
                     "loads %llu lines that it stored before",
                     n, pass.partial_renders, (unsigned long long)reloaded[n]);
    }
  }
}

namespace {

// Tiles with traffic at the ports (a load, a group or a store) whose stores are not all
// acknowledged
size_t tiles_open(const ResolveTraffic& traffic) {
  size_t open = 0;
  for (const auto& entry : traffic.tiles()) {
    const ResolveTraffic::Tile& tile = entry.second;
    bool acknowledged = !tile.stores.empty();
    for (const size_t k : tile.stores) acknowledged = acknowledged && traffic.stores()[k].done != kNever;
    if (!acknowledged) open++;
  }
  return open;
}

// A 256x128 frame of 16x16 tiles: one pass at 1x with one layer, loading colour and depth, then
// one at 4x with two or three layers, loads and clears mixed
TestScene small_tile_frame(Random& random, const char* name) {
  TestScene t;
  t.scene.name = name;
  t.scene.memory = dm::Memory(random.next() | 1);
  dm::SceneBuilder b(t.scene);
  for (unsigned n = 0; n < 2; n++) {
    dm::PassState pass = rgba8_pass(random, n, n == 0 ? 256 : 128, n == 0 ? 128 : 64);
    pass.tile_size = dm::TILE_16X16;
    pass.msaa4 = n == 1;
    set_layers(random, pass, n, n == 0 ? 1 : 2 + random.below(2));
    add_depth(pass, n);
    if (n == 0) {
      pass.target[0].load_op = dm::LOAD_LOAD;
      pass.depth.load_op = dm::LOAD_LOAD;
    } else {
      mix_loads(random, pass);
    }
    b.pass_begin(pass);
    full_draws(random, b, pass, n, 3);
    b.pass_end();
  }
  return t;
}

}  // namespace

// Reset together with the memory, vertex source and shader while many 16x16 tiles are open at
// the ports, then a full frame of 16x16 tiles against the model
void test_slot_reset(Context& c) {
  Random random(c.random.next());
  // Long memory latency keeps more tiles open at once than the two buffers hold. It slows the
  // loads as much as it delays the write responses, so that seven is about the most a 16x16
  // frame that loads keeps open while groups are at the shader.
  c.config.axi.latency = 600;
  Env env(c.argc, c.argv, c.config);
  for (unsigned round = 0; round < 2; round++) {
    env.reset(8, true);
    TestScene first = small_tile_frame(random, "interrupted frame");
    auto interrupted = std::make_unique<SceneRun>(env, first.scene, first.options);
    auto traffic = std::make_unique<ResolveTraffic>(env);
    interrupted->prepare();
    std::map<unsigned, std::vector<uint16_t>> draws;
    for (const dm::TriangleResult& triangle : interrupted->expected().triangles) {
      draws[triangle.id.pass].push_back(triangle.id.draw_id);
    }
    for (unsigned n = 0; n < interrupted->expected().passes.size(); n++) {
      traffic->add_pass(n, interrupted->expected().passes[n].state, draws[n]);
    }
    interrupted->start();
    traffic->attach();

    const size_t wanted = 6 + random.below(2);
    const uint64_t groups = 200 + random.below(400);
    env.wait_until(
        [&] {
          return env.shader.groups >= groups && env.shader.pending() > 0 &&
                 tiles_open(*traffic) >= wanted;
        },
        400000, "open tiles before the reset");
    const size_t open = tiles_open(*traffic);
    Errors::note("reset together with %zu tiles open at the ports, %zu load reads in flight, %zu "
                 "AXI transactions and %zu groups in flight",
                 open, traffic->loads_in_flight(), env.axi.in_flight(), env.shader.pending());
    if (open < wanted || env.shader.pending() == 0) {
      Errors::report("the scene does not reach its case: %zu tiles open and %zu groups at the "
                     "shader at the reset, %zu tiles planned",
                     open, env.shader.pending(), wanted);
    }
    traffic.reset();
    interrupted.reset();
    const uint64_t hold = 3 + random.below(5);
    TestScene next = small_tile_frame(random, "frame after reset");
    run_after_reset(env, true, hold, next, [&](SceneRun& run) {
      expect_traffic(run);
      for (unsigned n = 0; n < 2; n++) {
        if (!run.expected().passes[n].valid ||
            run.expected().passes[n].state.tile_size != dm::TILE_16X16) {
          Errors::report("the scene does not reach its case: pass %u of the frame after reset "
                         "is not a valid 16x16 pass",
                         n);
        }
      }
    });
    if (Errors::count()) return;
  }
}

}  // namespace tb
