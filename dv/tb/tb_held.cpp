// Groups that wait for their block in the scoreboard, behind the previous tile of their slot
#include "tb_held.h"

#include <algorithm>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "tb_scenes.h"

namespace tb {

namespace {

constexpr uint64_t kNone = ~uint64_t(0);
constexpr unsigned kTags = 128;
constexpr unsigned kTrianglesPerTile = 48;

// Scenes that move several times more tile data than they rasterize are paced by their stores,
// and tile N would drain long before tile N+2 starts. At a mean shader latency of 1000 the
// groups in flight pace the tiles instead, so tile N still has groups at the shader when tile
// N+2 starts. Scenes with depth tests or discards, whose groups come slower, take 400.
constexpr unsigned kLongLatency = 1000;
constexpr unsigned kMediumLatency = 400;

// Colour layers of a pass: one per target at 1x, and at 4x one per RGBA8 or RGB10A2 target and
// two per RGBA16F target
unsigned pass_layers(const dm::PassState& pass) {
  unsigned layers = 0;
  for (const dm::TargetConfig& t : pass.target) {
    if (t.enable) layers += pass.msaa4 ? dm::format_bytes(t.format) / 4 : 1;
  }
  return layers;
}

bool one_slot_a_buffer(const dm::PassState& pass) {
  if (pass.tile_size == dm::TILE_32X32) return true;
  return pass.tile_size == dm::TILE_32X16 && pass.msaa4 && pass_layers(pass) > 4;
}

// Whether a group at the port shows the model's early or late coverage, when the two differ
enum class Way { kSame, kEarly, kLate, kNeither };

// Groups taken at the group port in a block while the shader still holds groups of the previous
// tile of the same buffer in that block. With one slot a buffer that tile is tile N and the
// group's tile is N + 2, and the block cannot have drained, so a group there has passed the block
// gate before its block was ready. One that tests neither depth nor stencil is held in the
// scoreboard, and one that tests depth or stencil must have been sent on late.
class AheadMeter {
 public:
  AheadMeter(Env& env, const SceneRun& run, const dm::Scene& scene)
      : env_(env), expected_(run.expected().groups) {
    for (size_t k = 0; k < expected_.size(); k++) {
      const dm::ExpectedGroup& e = expected_[k];
      model_groups_.emplace(group_key(e.draw_id, e.index[0], e.block_x, e.block_y), k);
    }
    const auto states = draw_states_of(scene.commands);
    for (const dm::TriangleResult& triangle : run.expected().triangles) {
      const dm::PassState& pass = run.expected().passes[triangle.id.pass].state;
      Draw& draw = draws_[triangle.id.draw_id];
      draw.pass = triangle.id.pass;
      tile_extent(pass.tile_size, &draw.tile_w, &draw.tile_h);
      const auto state = states.find(triangle.id.draw_id);
      draw.tests = state != states.end() &&
                   (state->second.depth_test || state->second.stencil_enable);
    }
  }

  void attach() {
    inner_ = env_.on_cycle;
    env_.on_cycle = [this] {
      if (inner_) inner_();
      clock();
    };
  }
  void detach() { env_.on_cycle = inner_; }

  uint64_t groups = 0;
  uint64_t tested = 0;        // groups of draws that test depth or stencil
  uint64_t held = 0;          // untested groups taken ahead of tile N's returns in their block
  uint64_t tested_ahead = 0;  // tested groups taken there
  uint64_t ahead_late = 0;    // of those, with late coverage that differs from the early one
  uint64_t ahead_early = 0;   // of those, with early coverage that differs from the late one
  uint64_t tiles = 0;
  uint64_t load_lines = 0;
  std::string first_ahead_early;
  std::set<uint64_t> held_blocks;          // tile instance << 8 | block
  std::set<uint64_t> held_tiles;           // tile instances
  std::set<uint64_t> mixed_tiles;          // with held groups and tested groups both
  unsigned in_flight() const { return in_flight_; }

  // Every group taken, by tile (pass << 40 | ty << 16 | tx) and block of the tile
  struct Taken {
    uint64_t tile = 0;
    unsigned block = 0;
    uint64_t cycle = 0;
    bool tests = false;
    uint16_t draw_id = 0;
    Way way = Way::kSame;
  };
  std::vector<Taken> taken;

 private:
  static uint64_t group_key(uint16_t draw_id, uint32_t index, uint16_t block_x, uint16_t block_y) {
    return (uint64_t(draw_id) << 48) ^ (uint64_t(index) << 24) ^ (uint64_t(block_y) << 12) ^
           block_x;
  }

  // The model's group of the same triangle, block and quads
  Way way_of(const GroupPins& g) const {
    const auto range =
        model_groups_.equal_range(group_key(g.draw_id, g.index[0], g.block_x, g.block_y));
    for (auto it = range.first; it != range.second; ++it) {
      const dm::ExpectedGroup& e = expected_[it->second];
      bool same = e.draw_id == g.draw_id && e.block_x == g.block_x && e.block_y == g.block_y;
      for (unsigned i = 0; i < 3; i++) same &= e.index[i] == g.index[i];
      for (unsigned i = 0; i < kGroupQuads && same; i++) {
        if ((g.quad_valid >> i) & 1) same = e.quad[i] == int(g.quad_y[i] * 4u + g.quad_x[i]);
      }
      if (!same) continue;
      bool early = true, late = true;
      for (unsigned i = 0; i < kGroupQuads; i++) {
        const uint16_t seen = ((g.quad_valid >> i) & 1) ? g.coverage[i] : 0;
        early &= seen == e.early[i];
        late &= seen == e.late[i];
      }
      if (early && late) return Way::kSame;
      if (early) return Way::kEarly;
      if (late) return Way::kLate;
    }
    return Way::kNeither;  // the port check reports it
  }

  struct Draw {
    unsigned pass = 0;
    uint32_t tile_w = 32;
    uint32_t tile_h = 32;
    bool tests = false;
  };
  struct Flight {
    uint64_t block = 0;
    uint8_t beats = 0;
  };

  void clock() {
    // Return beats
    const ReturnPins& beat = env_.shader_in.ret;
    if (beat.valid && env_.ret_ready) {
      Flight& flight = flight_[beat.tag & 127];
      if (flight.beats > 0 && --flight.beats == 0) {
        in_flight_--;
        at_shader_[flight.block]--;
      }
    }

    // Load lines landed
    for (unsigned p = 0; p < kAxiPorts; p++) {
      const AxiSubordinatePins& in = env_.axi_in[p];
      if (in.rvalid && env_.axi_out[p].rready && in.rlast && (in.rid >> 8) == dm::CLIENT_LOAD) {
        load_lines++;
      }
    }

    // Groups
    const GroupPins& g = env_.group_out;
    if (!g.valid || !env_.shader_in.grp_ready) return;
    groups++;
    const auto found = draws_.find(g.draw_id);
    if (found == draws_.end()) return;  // the port check reports it
    const Draw& draw = found->second;
    const unsigned buffer = g.buffer & 1;
    const uint64_t key = (uint64_t(draw.pass) << 40) |
                         (uint64_t(8u * g.block_y / draw.tile_h) << 16) |
                         (8u * g.block_x / draw.tile_w);
    if (key != key_[buffer]) {
      key_[buffer] = key;
      previous_[buffer] = current_[buffer];
      current_[buffer] = next_instance_++;
      tiles++;
    }
    const unsigned blocks_x = draw.tile_w / 8, blocks_y = draw.tile_h / 8;
    const unsigned block = (g.block_y % blocks_y) * blocks_x + g.block_x % blocks_x;
    const uint64_t here = (current_[buffer] << 8) | block;
    if (draw.tests) {
      tested++;
      if (held_tiles.count(current_[buffer])) mixed_tiles.insert(current_[buffer]);
    }

    const Way way = draw.tests ? way_of(g) : Way::kSame;
    if (previous_[buffer] != kNone) {
      const auto old = at_shader_.find((previous_[buffer] << 8) | block);
      if (old != at_shader_.end() && old->second > 0) {
        if (draw.tests) {
          tested_ahead++;
          if (way == Way::kLate) ahead_late++;
          if (way == Way::kEarly && ahead_early++ == 0) {
            first_ahead_early = strprintf(
                "cycle %llu, tag %u, draw %u, block (%u,%u), block %u of tile (%llu,%llu) in "
                "buffer %u, with %u groups of the buffer's previous tile in that block at the "
                "shader",
                (unsigned long long)env_.cycle(), g.tag, g.draw_id, g.block_x, g.block_y, block,
                (unsigned long long)(key & 0xFFFF), (unsigned long long)((key >> 16) & 0xFFFF),
                buffer, old->second);
          }
        } else {
          held++;
          held_blocks.insert(here);
          held_tiles.insert(current_[buffer]);
        }
      }
    }

    taken.push_back({key, block, env_.cycle(), draw.tests, g.draw_id, way});

    Flight& flight = flight_[g.tag & 127];
    if (flight.beats > 0) {
      at_shader_[flight.block]--;
    } else {
      in_flight_++;
    }
    flight.block = here;
    flight.beats = g.targets;
    at_shader_[here]++;
  }

  Env& env_;
  const std::vector<dm::ExpectedGroup>& expected_;
  std::unordered_multimap<uint64_t, size_t> model_groups_;
  std::function<void()> inner_;
  std::unordered_map<uint16_t, Draw> draws_;
  Flight flight_[kTags] = {};
  unsigned in_flight_ = 0;
  std::unordered_map<uint64_t, unsigned> at_shader_;  // tile instance << 8 | block
  uint64_t key_[2] = {kNone, kNone};
  uint64_t current_[2] = {kNone, kNone};
  uint64_t previous_[2] = {kNone, kNone};
  uint64_t next_instance_ = 0;
};

// Cycle of the last R beat of the last load line of each block, keyed by tile << 8 | block
// of the tile. A line of 16 pixels at 4 bytes covers both blocks of its pair.
std::map<uint64_t, uint64_t> blocks_loaded(const ResolveTraffic& traffic,
                                           const std::vector<dm::PassState>& passes) {
  struct Surface {
    unsigned pass;
    uint64_t base;
    uint32_t pitch;
    uint32_t bytes;
  };
  std::vector<Surface> surfaces;
  for (unsigned n = 0; n < passes.size(); n++) {
    const dm::PassState& pass = passes[n];
    for (const dm::TargetConfig& t : pass.target) {
      if (!t.enable) continue;
      surfaces.push_back({n, t.base, t.pitch, dm::format_bytes(t.format)});
      if (pass.msaa4) {
        surfaces.push_back({n, t.ms_base, 4 * t.pitch, 4 * dm::format_bytes(t.format)});
      }
    }
    if (pass.depth.enable) {
      surfaces.push_back({n, pass.depth.base, pass.depth.pitch, 4});
      if (pass.msaa4) surfaces.push_back({n, pass.depth.ms_base, 4 * pass.depth.pitch, 16});
    }
  }

  std::map<uint64_t, uint64_t> loaded;
  for (const ResolveTraffic::Line& line : traffic.loads()) {
    for (const Surface& surface : surfaces) {
      const dm::PassState& pass = passes[surface.pass];
      const uint64_t end = surface.base + uint64_t(pass.height) * surface.pitch;
      if (line.addr < surface.base || line.addr >= end) continue;
      uint32_t tile_w = 32, tile_h = 32;
      tile_extent(pass.tile_size, &tile_w, &tile_h);
      const uint64_t offset = line.addr - surface.base;
      const uint32_t y = uint32_t(offset / surface.pitch);
      const uint32_t x = uint32_t(offset % surface.pitch / surface.bytes);
      const uint32_t pixels = std::max(1u, 64 / surface.bytes);
      const uint64_t tile =
          (uint64_t(surface.pass) << 40) | (uint64_t(y / tile_h) << 16) | (x / tile_w);
      for (uint32_t px = x; px < x + pixels; px += 8) {
        const unsigned block = (y % tile_h / 8) * (tile_w / 8) + px % tile_w / 8;
        uint64_t& cycle = loaded[(tile << 8) | block];
        cycle = std::max(cycle, line.done);
      }
      break;
    }
  }
  return loaded;
}

// Scene building

struct HeldScene {
  TestScene test;
  std::string what;
  bool loads = false;      // must load lines
  bool load_wait = false;  // must take held groups into blocks whose load has not landed
  bool mixed = false;   // must mix held groups with depth or stencil tested ones in a tile
  unsigned shader_latency = 0;  // mean, when it differs from the test's
};

uint32_t aligned_pitch(uint32_t width, uint8_t format) {
  return (width * dm::format_bytes(format) + 63) / 64 * 64;
}

// Targets of pass n in the given formats, cleared to random values and stored
void set_targets(Random& random, dm::PassState& pass, unsigned n,
                 const std::vector<uint8_t>& formats) {
  for (unsigned k = 0; k < dm::kMaxTargets; k++) {
    dm::TargetConfig& t = pass.target[k];
    if (k >= formats.size()) {
      t = dm::TargetConfig();
      continue;
    }
    random_target(random, pass, n, k);
    t.format = formats[k];
    t.pitch = aligned_pitch(pass.width, t.format);
    if (t.format != dm::FMT_RGBA16F) t.clear_color &= 0xFFFFFFFFu;
    t.load_op = dm::LOAD_CLEAR;
  }
}

uint8_t narrow_format(Random& random) {
  return random.chance(0.5) ? dm::FMT_RGBA8 : dm::FMT_RGB10A2;
}

// Formats of up to four targets that add up to the given 4x layers, in random order
std::vector<uint8_t> formats_for_layers(Random& random, unsigned layers) {
  std::vector<unsigned> wide_counts;
  for (unsigned wide = 0; 2 * wide <= layers; wide++) {
    const unsigned targets = layers - wide;
    if (targets >= 1 && targets <= dm::kMaxTargets) wide_counts.push_back(wide);
  }
  const unsigned wide = wide_counts[random.below(unsigned(wide_counts.size()))];
  std::vector<uint8_t> formats(wide, dm::FMT_RGBA16F);
  while (formats.size() < layers - wide) formats.push_back(narrow_format(random));
  for (size_t k = formats.size(); k > 1; k--) {
    std::swap(formats[k - 1], formats[random.below(unsigned(k))]);
  }
  return formats;
}

// A 4x pass stores its targets resolved only, because storing the samples as well would make
// the store four times as long and tile N would drain before tile N+2 could start
dm::PassState held_pass(Random& random, unsigned n, uint32_t width, uint32_t height,
                        uint8_t tile_size, bool msaa4, const std::vector<uint8_t>& formats) {
  dm::PassState pass = rgba8_pass(random, n, width, height);
  pass.tile_size = tile_size;
  pass.tile_order = uint8_t(random.below(3));
  pass.msaa4 = msaa4;
  set_targets(random, pass, n, formats);
  for (dm::TargetConfig& t : pass.target) {
    if (t.enable && msaa4) t.store_op = dm::STORE_RESOLVE;
  }
  return pass;
}

unsigned pass_tiles(const dm::PassState& pass) {
  uint32_t tile_w = 32, tile_h = 32;
  tile_extent(pass.tile_size, &tile_w, &tile_h);
  return ((pass.width + tile_w - 1) / tile_w) * ((pass.height + tile_h - 1) / tile_h);
}

// Triangles about three pixels across, each inside an 8x8 block chosen at random and so one
// group, with one in eight up to 12 pixels across anywhere in the area
std::vector<dm::Vertex> small_triangles(Random& random, const dm::PassState& pass,
                                        unsigned count, uint32_t first_index,
                                        bool random_depth) {
  const uint32_t w = pass.width, h = pass.height;
  std::vector<dm::Vertex> list;
  for (unsigned k = 0; k < count; k++) {
    const float z = random_depth ? float(0.05 + 0.9 * random.uniform()) : 0.5f;
    double x, y, size;
    if (random.chance(0.125)) {
      size = 4.0 + 8.0 * random.uniform();
      x = random.uniform() * (w - size);
      y = random.uniform() * (h - size);
    } else {
      size = 3.0;
      x = 8.0 * random.below(w / 8) + 0.5 + 4.0 * random.uniform();
      y = 8.0 * random.below(h / 8) + 0.5 + 4.0 * random.uniform();
    }
    const uint32_t index = first_index + 3 * k;
    list.push_back(vertex_at(index, x, y, w, h, z));
    list.push_back(vertex_at(index + 1, x + size, y + 0.5 * random.uniform(), w, h, z));
    list.push_back(vertex_at(index + 2, x + 0.5 * random.uniform(), y + size, w, h, z));
  }
  return list;
}

// Back-end states of the draws, each over every enabled target
enum class Look { kOpaque, kBlended, kMasked, kRandom };

void set_look(Random& random, dm::DrawState& state, const dm::PassState& pass, Look look) {
  for (unsigned k = 0; k < dm::kMaxTargets; k++) {
    if (!pass.target[k].enable) continue;
    dm::BlendTarget& blend = state.be.blend[k];
    switch (look) {
      case Look::kOpaque:
        break;
      case Look::kBlended:
        random_blend(random, state, false, k);
        blend.enable = true;
        break;
      case Look::kMasked:
        blend.write_mask = uint8_t(1 + random.below(14));
        break;
      case Look::kRandom:
        random_blend(random, state, false, k);
        break;
    }
  }
}

// Every group takes a beat of the scoreboard's holding buffer for each target, so a pass of n
// targets has at most 128 / n groups in flight. Tile N can only have groups left at the shader
// when tile N+2 starts if a tile has fewer, so the triangles of a tile are shared out by target.
unsigned triangles_per_tile(const dm::PassState& pass) {
  unsigned targets = 0;
  for (const dm::TargetConfig& t : pass.target) targets += t.enable ? 1 : 0;
  return kTrianglesPerTile / std::max(1u, targets);
}

// One draw of small triangles over the pass, with one of shares equal parts of each tile's
// triangles
void draw_small(Random& random, dm::SceneBuilder& b, const dm::PassState& pass,
                const dm::DrawState& state, unsigned shares, bool random_depth) {
  const unsigned count = std::max(1u, triangles_per_tile(pass) * pass_tiles(pass) / shares);
  b.draw_state(state);
  b.draw(dm::TOPO_TRI_LIST,
         small_triangles(random, pass, count, 10000u * state.be.draw_id, random_depth));
}

// Opaque, blended, write-masked and random draws in turn, each taking a share of the triangles
void draw_looks(Random& random, dm::SceneBuilder& b, const dm::PassState& pass,
                uint16_t first_draw, const std::vector<Look>& looks) {
  for (size_t d = 0; d < looks.size(); d++) {
    dm::DrawState state = plain_state(pass.width, pass.height, uint16_t(first_draw + d));
    set_look(random, state, pass, looks[d]);
    draw_small(random, b, pass, state, unsigned(looks.size()), false);
  }
}

HeldScene held_start(Random& random, const char* name) {
  HeldScene s;
  s.test.scene.name = name;
  s.test.scene.memory = dm::Memory(random.next() | 1);
  s.what = name;
  return s;
}

// Two passes of one RGBA8 target in 32x32 tiles, so that the slot order runs on from the first
// pass into the second
HeldScene held_one_layer(Random& random, const char* name) {
  HeldScene s = held_start(random, name);
  dm::SceneBuilder b(s.test.scene);
  for (unsigned n = 0; n < 2; n++) {
    dm::PassState pass = held_pass(random, n, 128, 96, dm::TILE_32X32, false, {dm::FMT_RGBA8});
    pass.tile_order = dm::ORDER_ROW_MAJOR;
    b.pass_begin(pass);
    draw_looks(random, b, pass, uint16_t(16 * n + 1),
               {Look::kOpaque, Look::kBlended, Look::kMasked, Look::kBlended, Look::kOpaque,
                Look::kRandom});
    b.pass_end();
  }
  return s;
}

// Two to four targets of random formats at 1x, each cleared, loaded or left at random
HeldScene held_targets(Random& random) {
  HeldScene s = held_start(random, "several targets");
  s.shader_latency = kLongLatency;
  dm::SceneBuilder b(s.test.scene);
  std::vector<uint8_t> formats(2 + random.below(3));
  for (uint8_t& format : formats) {
    format = random.chance(0.3) ? dm::FMT_RGBA16F : narrow_format(random);
  }
  dm::PassState pass = held_pass(random, 0, 128, 96, dm::TILE_32X32, false, formats);
  for (dm::TargetConfig& t : pass.target) {
    if (t.enable) t.load_op = uint8_t(random.below(3));
  }
  b.pass_begin(pass);
  draw_looks(random, b, pass, 1,
             {Look::kBlended, Look::kRandom, Look::kOpaque, Look::kMasked, Look::kRandom});
  b.pass_end();
  return s;
}

// 4x in 32x32 tiles with one to four layers
HeldScene held_msaa(Random& random) {
  HeldScene s = held_start(random, "4x in 32x32 tiles");
  s.shader_latency = kLongLatency;
  dm::SceneBuilder b(s.test.scene);
  const std::vector<uint8_t> formats = formats_for_layers(random, 1 + random.below(4));
  dm::PassState pass = held_pass(random, 0, 128, 96, dm::TILE_32X32, true, formats);
  b.pass_begin(pass);
  draw_looks(random, b, pass, 1, {Look::kRandom, Look::kBlended, Look::kMasked, Look::kOpaque});
  b.pass_end();
  return s;
}

// 4x in 32x16 tiles with five to eight layers, a deep layout of one slot a buffer
HeldScene held_deep(Random& random) {
  HeldScene s = held_start(random, "deep 4x in 32x16 tiles");
  s.shader_latency = kLongLatency;
  dm::SceneBuilder b(s.test.scene);
  const std::vector<uint8_t> formats = formats_for_layers(random, 5 + random.below(4));
  dm::PassState pass = held_pass(random, 0, 128, 64, dm::TILE_32X16, true, formats);
  b.pass_begin(pass);
  draw_looks(random, b, pass, 1, {Look::kBlended, Look::kOpaque, Look::kRandom, Look::kMasked});
  b.pass_end();
  return s;
}

// Two RGBA16F targets loaded and drawn blended or masked, so that each held group lands on
// loaded colour. They load 256 lines a tile, more than the resolve unit's 192 load lines, so a
// tile's last lines are read only once it has its slot and land after its first groups.
HeldScene held_loaded(Random& random) {
  HeldScene s = held_start(random, "colour loaded");
  s.shader_latency = kLongLatency;
  s.loads = true;
  s.load_wait = true;
  dm::SceneBuilder b(s.test.scene);
  dm::PassState pass = held_pass(random, 0, 128, 96, dm::TILE_32X32, false,
                                 {dm::FMT_RGBA16F, dm::FMT_RGBA16F});
  for (dm::TargetConfig& t : pass.target) {
    if (t.enable) t.load_op = dm::LOAD_LOAD;
  }
  b.pass_begin(pass);
  draw_looks(random, b, pass, 1, {Look::kBlended, Look::kMasked, Look::kBlended, Look::kRandom});
  b.pass_end();
  return s;
}

// Draws that may discard, blended and masked, between draws that do not
HeldScene held_discard(Random& random) {
  HeldScene s = held_start(random, "draws that may discard");
  s.shader_latency = kMediumLatency;
  dm::SceneBuilder b(s.test.scene);
  std::vector<uint8_t> formats(1 + random.below(2));
  for (uint8_t& format : formats) format = narrow_format(random);
  dm::PassState pass = held_pass(random, 0, 128, 96, dm::TILE_32X32, false, formats);
  b.pass_begin(pass);
  const Look looks[] = {Look::kBlended, Look::kOpaque, Look::kMasked, Look::kBlended};
  for (uint16_t d = 0; d < 4; d++) {
    dm::DrawState state = plain_state(pass.width, pass.height, uint16_t(d + 1));
    set_look(random, state, pass, looks[d]);
    state.be.may_discard = d % 2 == 0;
    draw_small(random, b, pass, state, 4, false);
  }
  b.pass_end();
  return s;
}

dm::StencilFace stencil_face(Random& random) {
  static const uint8_t ops[] = {dm::SOP_REPLACE, dm::SOP_INCR_SAT, dm::SOP_INVERT,
                                dm::SOP_INCR_WRAP, dm::SOP_DECR_WRAP};
  dm::StencilFace face;
  face.write_mask = random.chance(0.7) ? 0xFF : uint8_t(random.next());
  face.read_mask = 0xFF;
  face.ref_value = uint8_t(random.below(4));
  face.func = random.chance(0.5) ? dm::CMP_ALWAYS : uint8_t(random.below(8));
  face.zpass_op = ops[random.below(5)];
  face.zfail_op = uint8_t(random.below(8));
  face.fail_op = uint8_t(random.below(8));
  return face;
}

// Untested draws, depth-tested draws and a stencil draw over a depth surface, cleared or with
// colour and depth loaded, in an order that starts every tile with untested groups
HeldScene held_depth_mix(Random& random, const char* name, bool load) {
  HeldScene s = held_start(random, name);
  s.mixed = true;
  s.loads = load;
  s.shader_latency = kMediumLatency;
  dm::SceneBuilder b(s.test.scene);
  dm::PassState pass = held_pass(random, 0, 128, 96, dm::TILE_32X32, false, {dm::FMT_RGBA8});
  add_depth(pass, 0);
  pass.depth.clear_stencil = uint8_t(random.below(4));
  if (load) {
    pass.target[0].load_op = dm::LOAD_LOAD;
    pass.depth.load_op = dm::LOAD_LOAD;
  }
  b.pass_begin(pass);
  for (uint16_t d = 0; d < 6; d++) {
    dm::DrawState state = plain_state(pass.width, pass.height, uint16_t(d + 1));
    switch (d) {
      case 0:
      case 5:
        set_look(random, state, pass, Look::kBlended);
        break;
      case 1:
        state.be.depth_test = true;
        state.be.depth_write = true;
        state.be.depth_func = dm::CMP_LESS;
        break;
      case 2:
        set_look(random, state, pass, Look::kMasked);
        break;
      case 3:
        set_look(random, state, pass, Look::kRandom);
        state.be.stencil_enable = true;
        state.be.stencil_front = stencil_face(random);
        state.be.stencil_back = stencil_face(random);
        break;
      case 4:
        set_look(random, state, pass, Look::kBlended);
        state.be.depth_test = true;
        state.be.depth_write = random.chance(0.5);
        state.be.depth_func = random.chance(0.5) ? dm::CMP_LEQUAL : dm::CMP_GREATER;
        break;
    }
    draw_small(random, b, pass, state, 6, true);
  }
  b.pass_end();
  return s;
}

// Runs

struct Figure {
  std::string what;
  uint64_t groups = 0;
  uint64_t tested = 0;
  uint64_t held = 0;
  uint64_t tiles = 0;
  size_t held_tiles = 0;
  size_t held_blocks = 0;
  size_t mixed_tiles = 0;
  uint64_t load_lines = 0;
  uint64_t before_load = 0;
  uint64_t tested_ahead = 0;  // tested groups taken where held groups could be
  uint64_t ahead_late = 0;    // of those, seen late where late and early coverage differ
  uint64_t tested_before_load = 0;
  uint64_t before_load_late = 0;
  uint64_t cycles = 0;
};

Figure run_held(Context& c, const EnvConfig& config, const HeldScene& scene) {
  const TestScene& t = scene.test;
  EnvConfig scene_config = config;
  if (scene.shader_latency) scene_config.shader.mean_latency = scene.shader_latency;
  Env env(c.argc, c.argv, scene_config);
  env.reset(8, true);
  SceneRun run(env, t.scene, t.options);
  run.prepare();

  std::map<unsigned, std::vector<uint16_t>> draws;
  for (const dm::TriangleResult& triangle : run.expected().triangles) {
    draws[triangle.id.pass].push_back(triangle.id.draw_id);
  }
  ResolveTraffic traffic(env);
  for (size_t n = 0; n < run.expected().passes.size(); n++) {
    const dm::PassResult& pass = run.expected().passes[n];
    if (!pass.valid) Errors::report("%s: the model refuses pass %zu", scene.what.c_str(), n);
    if (!one_slot_a_buffer(pass.state)) {
      Errors::report("%s: the scene does not reach its case: pass %zu has more than one slot a "
                     "buffer (tile size %u, %s, %u layers)",
                     scene.what.c_str(), n, pass.state.tile_size, pass.state.msaa4 ? "4x" : "1x",
                     pass_layers(pass.state));
    }
    traffic.add_pass(unsigned(n), pass.state, draws[unsigned(n)]);
  }

  run.start();
  traffic.attach();
  AheadMeter meter(env, run, t.scene);
  meter.attach();
  run.run_to_idle();
  meter.detach();
  run.check();
  print_stats(run);
  expect_traffic(run);

  Figure f;
  f.what = scene.what;
  f.groups = meter.groups;
  f.tested = meter.tested;
  f.held = meter.held;
  f.tiles = meter.tiles;
  f.held_tiles = meter.held_tiles.size();
  f.held_blocks = meter.held_blocks.size();
  f.mixed_tiles = meter.mixed_tiles.size();
  f.load_lines = meter.load_lines;
  f.cycles = run.end_cycle - run.start_cycle;

  // Groups taken into blocks whose load lines had not all landed. A group that tests depth or
  // stencil there passed the gate before its block was loaded and must have been sent on late.
  std::vector<dm::PassState> passes;
  for (const dm::PassResult& pass : run.expected().passes) passes.push_back(pass.state);
  const std::map<uint64_t, uint64_t> loaded = blocks_loaded(traffic, passes);
  uint64_t early_before_load = 0;
  std::string first_early;
  for (const AheadMeter::Taken& group : meter.taken) {
    const auto found = loaded.find((group.tile << 8) | group.block);
    if (found == loaded.end()) continue;
    if (!group.tests && group.cycle < found->second) f.before_load++;
    if (!group.tests || group.cycle > found->second) continue;
    f.tested_before_load++;
    if (group.way == Way::kLate) f.before_load_late++;
    if (group.way == Way::kEarly && early_before_load++ == 0) {
      first_early = strprintf("cycle %llu, draw %u, block %u of tile (%llu,%llu), whose last "
                              "load line landed at cycle %llu",
                              (unsigned long long)group.cycle, group.draw_id, group.block,
                              (unsigned long long)(group.tile & 0xFFFF),
                              (unsigned long long)((group.tile >> 16) & 0xFFFF),
                              (unsigned long long)found->second);
    }
  }
  f.tested_ahead = meter.tested_ahead;
  f.ahead_late = meter.ahead_late;

  Errors::note("held groups, %s: %llu groups of tile N+2 taken in a block before the shader had "
               "returned the last beat of tile N's groups there, in %zu blocks of %zu tiles; "
               "%llu groups, %llu tiles at the port, %llu groups tested depth or stencil, %zu "
               "tiles mixed held and tested groups, %llu load lines, %llu untested groups taken "
               "into a block before its load had landed, %llu cycles",
               f.what.c_str(), (unsigned long long)f.held, f.held_blocks, f.held_tiles,
               (unsigned long long)f.groups, (unsigned long long)f.tiles,
               (unsigned long long)f.tested, f.mixed_tiles, (unsigned long long)f.load_lines,
               (unsigned long long)f.before_load, (unsigned long long)f.cycles);

  // The meter must see the groups that the run matched
  if (meter.groups != run.groups().groups || meter.in_flight() != 0) {
    Errors::report("%s: the meter took %llu groups and left %u tags in flight, the port check "
                   "%llu groups",
                   f.what.c_str(), (unsigned long long)meter.groups, meter.in_flight(),
                   (unsigned long long)run.groups().groups);
  }
  if (meter.ahead_early > 0) {
    Errors::report("%s: %llu groups of draws that test depth or stencil were tested early in a "
                   "block before the shader had returned the groups of the buffer's previous "
                   "tile there, first at %s",
                   f.what.c_str(), (unsigned long long)meter.ahead_early,
                   meter.first_ahead_early.c_str());
  }
  if (f.held == 0) {
    Errors::report("%s: the scene does not reach its case: no group of tile N+2 was taken in a "
                   "block before tile N's groups there had returned",
                   f.what.c_str());
  }
  if (scene.mixed && (f.tested == 0 || f.mixed_tiles == 0)) {
    Errors::report("%s: the scene does not reach its case: %llu tested groups, %zu tiles mixing "
                   "them with held groups",
                   f.what.c_str(), (unsigned long long)f.tested, f.mixed_tiles);
  }
  if (scene.mixed && f.ahead_late + f.before_load_late == 0) {
    Errors::report("%s: the scene does not reach its case: no group that tests depth or stencil "
                   "was taken into a block that was not ready and showed late coverage that "
                   "differs from its early one (%llu taken ahead, %llu before their load)",
                   f.what.c_str(), (unsigned long long)f.tested_ahead,
                   (unsigned long long)f.tested_before_load);
  }
  if (early_before_load > 0) {
    Errors::report("%s: %llu groups of draws that test depth or stencil were tested early in a "
                   "block before its load had landed, first at %s",
                   f.what.c_str(), (unsigned long long)early_before_load, first_early.c_str());
  }
  if (scene.loads && f.load_lines == 0) {
    Errors::report("%s: the scene does not reach its case: no load line landed", f.what.c_str());
  }
  if (scene.load_wait && f.before_load == 0) {
    Errors::report("%s: the scene does not reach its case: no group was taken into a block "
                   "before its load had landed",
                   f.what.c_str());
  }
  return f;
}

}  // namespace

void test_held_groups(Context& c) {
  Random random(c.random.next());
  EnvConfig youngest = c.config;
  youngest.shader.youngest_first = true;
  EnvConfig stalled = c.config;
  stalled.shader.ready = 0.3;
  stalled.shader.mean_latency = 300;

  std::vector<Figure> figures;
  auto run = [&](const EnvConfig& config, const HeldScene& scene) {
    figures.push_back(run_held(c, config, scene));
  };
  run(c.config, held_one_layer(random, "one RGBA8 layer, two passes"));
  run(c.config, held_targets(random));
  run(c.config, held_msaa(random));
  run(c.config, held_deep(random));
  run(c.config, held_loaded(random));
  run(c.config, held_discard(random));
  run(c.config, held_depth_mix(random, "depth and stencil draws mixed in", false));
  run(youngest, held_one_layer(random, "one RGBA8 layer, youngest first"));
  HeldScene stalled_scene =
      held_depth_mix(random, "depth and stencil loaded, shader back-pressure", true);
  stalled_scene.shader_latency = 0;
  run(stalled, stalled_scene);

  std::string summary;
  for (const Figure& f : figures) {
    summary += strprintf("\n  %-48s %5llu held of %5llu groups, %3zu blocks of %2zu tiles, "
                         "%5llu tested, %2zu mixed tiles, %4llu before their load, %4llu tested "
                         "ahead (%llu seen late), %4llu tested before their load (%llu seen "
                         "late), %6llu cycles",
                         (f.what + ":").c_str(), (unsigned long long)f.held,
                         (unsigned long long)f.groups, f.held_blocks, f.held_tiles,
                         (unsigned long long)f.tested, f.mixed_tiles,
                         (unsigned long long)f.before_load, (unsigned long long)f.tested_ahead,
                         (unsigned long long)f.ahead_late,
                         (unsigned long long)f.tested_before_load,
                         (unsigned long long)f.before_load_late, (unsigned long long)f.cycles);
  }
  Errors::note("held groups by scene:%s", summary.c_str());
}

}  // namespace tb
